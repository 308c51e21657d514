// Sticky event held as a level for another clock domain, cleared by its handshake.
module stg_event_cdc_src (
    input  logic clk,
    input  logic rst_n,
    input  logic decide,
    input  logic ready,
    input  logic event_pulse,
    output logic level,
    input  logic clear_req_async,
    output logic clear_ack,
    output logic quiet
);
  logic sticky_q;
  logic clear_pending;
  logic clear_answer;
  logic clear_served;

  // A refused clear returns no served bit, because the reset before it has already
  // cleared the sticky bit.
  stg_hs_recv u_clear (
      .clk(clk),
      .rst_n(rst_n),
      .decide(decide),
      .ready(ready),
      .req_async(clear_req_async),
      .respond(clear_pending),
      .ack(clear_ack),
      .pending(clear_pending),
      .answer(clear_answer),
      .served(clear_served),
      .quiet(quiet)
  );

  // An event on the cycle its clear is served stays sticky
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= 1'b0;
    end else if (event_pulse) begin
      sticky_q <= 1'b1;
    end else if (clear_pending) begin
      sticky_q <= 1'b0;
    end
  end

  assign level = sticky_q;

  logic unused_answer;
  assign unused_answer = clear_answer && clear_served;

endmodule
