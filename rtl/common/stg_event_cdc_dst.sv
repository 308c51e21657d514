// Status bit raised by a synchronized event level and cleared by write-one-to-clear.
module stg_event_cdc_dst (
    input  logic clk,
    input  logic rst_n,
    input  logic ready,
    input  logic level_async,
    input  logic clear,           // write of a one to the status bit
    output logic status,
    output logic clear_req,
    input  logic clear_ack_async
);
  logic level_sync;
  logic status_q;
  logic pending_q;  // clear written, handshake not started yet
  logic send_busy;
  logic send_done;
  logic clearing;
  logic raise;
  logic launch;

  // LEVEL SYNCHRONIZER
  stg_sync_2ff #(
      .WIDTH(1)
  ) u_level_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(level_async),
      .q(level_sync)
  );

  // CLEAR HANDSHAKE
  stg_hs_send u_clear (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .start(pending_q),
      .ack_async(clear_ack_async),
      .req(clear_req),
      .busy(send_busy),
      .done(send_done)
  );

  // STATUS BIT
  // The level is ignored from the write until the clear handshake has ended, so the level
  // still high from the cleared event cannot raise the bit again.
  assign clearing = pending_q || send_busy;
  assign raise = level_sync && !clearing && !status_q;
  assign launch = pending_q && ready && !send_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q  <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (raise) begin
        status_q <= 1'b1;
      end else if (clear && status_q) begin
        status_q  <= 1'b0;
        pending_q <= 1'b1;
      end

      if (launch) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign status = status_q;

  // The handshake returns no data
  logic unused_done;
  assign unused_done = send_done;

endmodule
