// Acknowledge side of a four-phase level handshake from another clock domain.
module stg_hs_recv
  import stg_pkg::SYNC_STAGES;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ready,      // both in-reset flag handshakes have completed
    input  logic req_async,
    input  logic respond,    // raise the acknowledge for the pending request
    output logic ack,
    output logic pending     // request seen and its data settled
);
  typedef enum logic [1:0] {
    RECV_DISARMED,
    RECV_IDLE,
    RECV_PENDING,
    RECV_ACK
  } recv_state_e;

  recv_state_e state_q;
  logic req_sync;
  logic req_held_q;
  logic [SYNC_STAGES-1:0] settle_q;  // ones once the synchronizer holds real samples
  logic settled;

  // REQUEST SYNCHRONIZER
  stg_sync_2ff #(
      .WIDTH(1)
  ) u_req_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(req_async),
      .q(req_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_held_q <= 1'b0;
      settle_q   <= '0;
    end else begin
      req_held_q <= req_sync;
      settle_q   <= {settle_q[SYNC_STAGES-2:0], 1'b1};
    end
  end

  assign settled = settle_q[SYNC_STAGES-1];

  // STATE
  // A request still high from before a reset is never served, because the receiver arms
  // only after it has seen the request low. The low may be seen while not ready, so that
  // a request raised as soon as the other side turns ready cannot race the arming.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RECV_DISARMED;
      ack <= 1'b0;
    end else begin
      unique case (state_q)
        RECV_DISARMED: begin
          if (settled && !req_sync) begin
            state_q <= RECV_IDLE;
          end
        end
        RECV_IDLE: begin
          if (ready && req_sync && req_held_q) begin
            state_q <= RECV_PENDING;
          end
        end
        RECV_PENDING: begin
          if (!ready) begin
            state_q <= RECV_DISARMED;
          end else if (!req_sync) begin
            state_q <= RECV_IDLE;
          end else if (respond) begin
            state_q <= RECV_ACK;
            ack <= 1'b1;
          end
        end
        RECV_ACK: begin
          if (!ready) begin
            state_q <= RECV_DISARMED;
            ack <= 1'b0;
          end else if (!req_sync) begin
            state_q <= RECV_IDLE;
            ack <= 1'b0;
          end
        end
        default: begin
          state_q <= RECV_DISARMED;
          ack <= 1'b0;
        end
      endcase
    end
  end

  assign pending = (state_q == RECV_PENDING);

endmodule
