// Request side of a four-phase level handshake into another clock domain.
module stg_hs_send (
    input  logic clk,
    input  logic rst_n,
    input  logic ready,      // both in-reset flag handshakes have completed
    input  logic start,      // taken when ready and not busy
    input  logic ack_async,
    output logic req,
    output logic busy,       // request or synchronized acknowledge high
    output logic done        // answer taken, returned data is settled
);
  logic ack_sync;
  logic ack_held_q;
  logic ack_settled;

  // ACKNOWLEDGE SYNCHRONIZER
  stg_sync_2ff #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(ack_async),
      .q(ack_sync)
  );

  // Data returned with the acknowledge may land one cycle after it, so the acknowledge
  // counts only when it has been high on two edges.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_held_q <= 1'b0;
    end else begin
      ack_held_q <= ack_sync;
    end
  end

  assign ack_settled = ack_sync && ack_held_q;

  // REQUEST
  // A raised request falls only on its answer. A reset of the other side leaves it high,
  // and the other side answers it as not served.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= 1'b0;
    end else if (!req) begin
      if (start && ready && !ack_sync) begin
        req <= 1'b1;
      end
    end else if (ack_settled) begin
      req <= 1'b0;
    end
  end

  assign busy = req || ack_sync;
  assign done = req && ack_settled;

endmodule
