// Second-order loop filter with frequency aid, manual mode and phase code register.
module stg_cdr_loop
  import stg_pkg::*;
(
    input logic clk_dsp,
    input logic rst_dsp_n,
    input gear_grp_t gear,  // of the stage 3 block's set
    input logic manual_mode,
    input logic [PI_W-1:0] manual_code,
    input logic signed [PD_W-1:0] pd_in,
    input logic signed [PMAX_SHIFT+8:0] ramp,
    input logic late,
    input logic early,
    output logic [PI_W-1:0] pi_code,
    output logic signed [FREQ_W-1:0] freq
);

  localparam int unsigned SCALED_W = PD_W + PHASE_FRAC;  // pd_in * 2^16
  localparam int unsigned LIMIT_W = 8 + PMAX_SHIFT;
  localparam int unsigned PROP_W = LIMIT_W + 1;
  localparam int unsigned ACC_FRAC = PHASE_FRAC + FREQ_ACC_FRAC;  // integrator fraction bits
  localparam int unsigned ACC_W = FREQ_W + FREQ_ACC_FRAC;
  localparam int unsigned SCALED_I_W = PD_W + ACC_FRAC;
  localparam int unsigned INT_W = ACC_W + 2;
  localparam int unsigned AID_W = 8 + FAID_SHIFT + FREQ_ACC_FRAC + 1;
  localparam int unsigned ACC_SUM_W = INT_W + 1;

  localparam logic signed [INT_W-1:0] INT_MAX = {1'b0, {(INT_W - 1) {1'b1}}};
  localparam logic signed [INT_W-1:0] INT_MIN = {1'b1, {(INT_W - 1) {1'b0}}};
  localparam logic signed [ACC_SUM_W-1:0] ACC_HIGH = ACC_SUM_W'(FREQ_MAX) <<< FREQ_ACC_FRAC;
  localparam logic signed [ACC_SUM_W-1:0] ACC_LOW = -(ACC_SUM_W'(FREQ_MAX) <<< FREQ_ACC_FRAC);
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (FREQ_ACC_FRAC - 1);
  localparam logic [THETA_W-1:0] CODE_STEP = THETA_W'(1) << PHASE_FRAC;

  logic signed [SCALED_W-1:0] scaled;
  logic signed [SCALED_W-1:0] scaled_p;
  logic signed [SCALED_I_W-1:0] scaled_acc;  // pd_in * 2^31
  logic signed [SCALED_I_W-1:0] scaled_i;
  logic signed [SCALED_W-1:0] pushed;  // proportional step plus the escape ramp
  logic signed [PROP_W-1:0] limit;
  logic signed [PROP_W-1:0] proportional;
  logic signed [INT_W-1:0] integral;
  logic signed [AID_W-1:0] aid_step;
  logic signed [AID_W-1:0] aid;

  // Stage 3 registers
  logic manual;
  logic signed [PROP_W-1:0] proportional_3;
  logic signed [INT_W-1:0] integral_3;
  logic signed [AID_W-1:0] aid_3;
  logic [PI_W-1:0] manual_code_3;

  logic [THETA_W-1:0] theta;
  logic [THETA_W-1:0] theta_auto;
  logic [THETA_W-1:0] theta_manual;
  logic [PI_W-1:0] distance;
  logic signed [ACC_W-1:0] integrator;  // f with FREQ_ACC_FRAC more fraction bits
  logic signed [ACC_W-1:0] rounded;
  logic signed [ACC_SUM_W-1:0] acc_sum;
  logic signed [ACC_W-1:0] acc_auto;

  // PROPORTIONAL AND INTEGRAL PATHS
  assign scaled = {pd_in, {PHASE_FRAC{1'b0}}};
  assign scaled_p = scaled >>> gear.kp;
  assign scaled_acc = {pd_in, {ACC_FRAC{1'b0}}};
  assign scaled_i = scaled_acc >>> gear.ki;
  assign limit = PROP_W'({gear.pmax, {PMAX_SHIFT{1'b0}}});
  assign pushed = scaled_p + SCALED_W'(ramp);

  always_comb begin
    if (pushed > SCALED_W'(limit)) begin
      proportional = limit;
    end else if (pushed < -SCALED_W'(limit)) begin
      proportional = -limit;
    end else begin
      proportional = PROP_W'(pushed);
    end
  end

  // The integral step is exact for every ki. A step beyond INT_W bits clamps the integrator
  // in any case, so it is saturated here.
  always_comb begin
    if (scaled_i > SCALED_I_W'(INT_MAX)) begin
      integral = INT_MAX;
    end else if (scaled_i < SCALED_I_W'(INT_MIN)) begin
      integral = INT_MIN;
    end else begin
      integral = INT_W'(scaled_i);
    end
  end

  // FREQUENCY AID
  assign aid_step = AID_W'({gear.faid_step, {(FAID_SHIFT + FREQ_ACC_FRAC) {1'b0}}});

  always_comb begin
    aid = '0;
    if (gear.faid_en && late) begin
      aid = -aid_step;
    end else if (gear.faid_en && early) begin
      aid = aid_step;
    end
  end

  // STAGE 3
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      manual <= 1'b0;
      manual_code_3 <= '0;
      proportional_3 <= '0;
      integral_3 <= '0;
      aid_3 <= '0;
    end else begin
      manual <= manual_mode;
      manual_code_3 <= manual_code;
      proportional_3 <= proportional;
      integral_3 <= integral;
      aid_3 <= aid;
    end
  end

  // PHASE AND FREQUENCY
  assign theta_auto = theta + THETA_W'(freq) + THETA_W'(proportional_3);
  assign distance   = manual_code_3 - theta[THETA_W-1-:PI_W];

  always_comb begin
    if (distance == '0) begin
      theta_manual = theta;
    end else if (distance[PI_W-1]) begin
      theta_manual = theta - CODE_STEP;
    end else begin
      theta_manual = theta + CODE_STEP;
    end
  end

  // INTEGRATOR
  assign acc_sum = ACC_SUM_W'(integrator) + ACC_SUM_W'(integral_3) + ACC_SUM_W'(aid_3);

  always_comb begin
    if (acc_sum > ACC_HIGH) begin
      acc_auto = ACC_W'(ACC_HIGH);
    end else if (acc_sum < ACC_LOW) begin
      acc_auto = ACC_W'(ACC_LOW);
    end else begin
      acc_auto = ACC_W'(acc_sum);
    end
  end

  // f is the integrator rounded to nearest, half up; the clamp keeps it within FREQ_MAX
  assign rounded = integrator + ROUND_HALF;
  assign freq = FREQ_W'(rounded >>> FREQ_ACC_FRAC);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      theta <= '0;
      integrator <= '0;
    end else if (manual) begin
      theta <= theta_manual;
    end else begin
      theta <= theta_auto;
      integrator <= acc_auto;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      pi_code <= '0;
    end else begin
      pi_code <= theta[THETA_W-1-:PI_W];
    end
  end

endmodule
