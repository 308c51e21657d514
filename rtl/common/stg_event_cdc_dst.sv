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
  logic clear_set;
  logic send_busy;
  logic send_done;
  logic raise;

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
  // The request rises on the write edge itself, because pclk may stop after the access and
  // an event raised in the meantime must not be taken by a late clear. A set bit implies an
  // idle handshake, so the send is refused only while the block is not ready. Such a clear
  // starts nothing, and the bit rises again if the DSP side still holds the event.
  assign clear_set = clear && status_q;

  stg_hs_send u_clear (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .start(clear_set),
      .ack_async(clear_ack_async),
      .req(clear_req),
      .busy(send_busy),
      .done(send_done)
  );

  // STATUS BIT
  // The level is ignored until the clear handshake has ended, so the level still high
  // from the cleared event cannot raise the bit again.
  assign raise = level_sync && !send_busy && !status_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= 1'b0;
    end else if (raise) begin
      status_q <= 1'b1;
    end else if (clear_set) begin
      status_q <= 1'b0;
    end
  end

  assign status = status_q;

  // The handshake returns no data
  logic unused_done;
  assign unused_done = send_done;

endmodule
