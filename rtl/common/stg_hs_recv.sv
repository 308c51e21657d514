// Acknowledge side of a four-phase level handshake from another clock domain.
module stg_hs_recv (
    input  logic clk,
    input  logic rst_n,
    input  logic decide,     // own in-reset flag state is DONE
    input  logic ready,      // both in-reset flag handshakes have completed
    input  logic req_async,
    input  logic respond,    // serve the pending request and raise the acknowledge
    output logic ack,
    output logic pending,    // request seen and its data settled, may be served now
    output logic answer,     // this edge raises the acknowledge
    output logic served,     // with answer: 1 served, 0 refused
    output logic quiet       // acknowledge low and request seen low
);
  typedef enum logic [2:0] {
    RECV_WAIT,
    RECV_IDLE,
    RECV_PENDING,
    RECV_ANSWER,
    RECV_REFUSE
  } recv_state_e;

  recv_state_e state_q;
  logic req_sync;
  logic req_held_q;
  logic refuse;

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
    end else begin
      req_held_q <= req_sync;
    end
  end

  // DECISIONS
  // A request high on the first DONE edge after a reset may be older than the reset, so it
  // is refused whatever its age. The reset is synchronous and the state still reads as
  // before on the reset edge, so both decisions are masked there to keep the returned values
  // and the command pulses off that edge.
  assign refuse  = (state_q == RECV_WAIT) && decide && req_sync && rst_n;
  assign pending = (state_q == RECV_PENDING) && ready && rst_n;
  assign answer  = refuse || (pending && req_sync && respond);
  assign served  = !refuse;
  assign quiet   = !ack && !req_sync;

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RECV_WAIT;
      ack <= 1'b0;
    end else begin
      unique case (state_q)
        RECV_WAIT: begin
          if (refuse) begin
            state_q <= RECV_REFUSE;
            ack <= 1'b1;
          end else if (decide) begin
            state_q <= RECV_IDLE;
          end
        end
        RECV_IDLE: begin
          if (ready && req_sync && req_held_q) begin
            state_q <= RECV_PENDING;
          end
        end
        RECV_PENDING: begin
          if (!req_sync) begin
            state_q <= RECV_IDLE;
          end else if (answer) begin
            state_q <= RECV_ANSWER;
            ack <= 1'b1;
          end
        end
        RECV_ANSWER, RECV_REFUSE: begin
          if (!req_sync) begin
            state_q <= RECV_IDLE;
            ack <= 1'b0;
          end
        end
        default: begin
          state_q <= RECV_WAIT;
          ack <= 1'b0;
        end
      endcase
    end
  end

endmodule
