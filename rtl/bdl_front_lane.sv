// Offset and gain correction of one lane, stages 2 to 5.
module bdl_front_lane
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ofs_event_s1,  // the stage-1 beat lands new offsets on this lane
    input logic gain_event_s2, // the stage-2 beat lands new gains on this lane

    input code_t code_s1,
    input logic  ovr_s1,

    input logic              ofs_wr,
    input logic [ OFS_W-1:0] ofs_val,
    input logic              gain_wr,
    input logic [GAIN_W-1:0] gain_val,

    output sample_t              sample_s5,
    output logic                 ovr_s5,
    output logic    [ OFS_W-1:0] ofs_active,
    output logic    [GAIN_W-1:0] gain_active,
    output logic                 ofs_pending,
    output logic                 gain_pending
);

  localparam int SCALED_W = CODE_W + SAMPLE_FRAC_W + 1;  // s = 16 x - ofs
  localparam int HALF_W = GAIN_W / 2;
  localparam int PARTIAL_W = SCALED_W + HALF_W;
  localparam int PRODUCT_W = SCALED_W + GAIN_W;
  localparam int ROUNDED_W = PRODUCT_W - GAIN_SHIFT;
  localparam int SUM_W = SCALED_W + 1;

  localparam logic signed [PRODUCT_W-1:0] GAIN_ROUND = PRODUCT_W'(1) <<< (GAIN_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX = SUM_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN = -SUM_W'(1 << (SAMPLE_W - 1));

  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic [OFS_W-1:0] ofs_pending_value;
  logic [GAIN_W-1:0] gain_pending_value;
  logic ofs_take;  // pending offset lands on the stage-1 beat
  logic gain_take;  // pending gain lands on the stage-2 beat
  logic [OFS_W-1:0] ofs_use;
  logic [GAIN_W-1:0] gain_use;
  partial_t gain_high;
  partial_t gain_low;

  logic ovr_s2;
  logic ovr_s3;
  logic ovr_s4;
  scaled_t scaled_s2;
  scaled_t scaled_s3;
  scaled_t scaled_s4;
  partial_t partial_low_s3;
  partial_t partial_high_s3;
  rounded_t rounded_s4;
  sum_t sum_s4;

  // COEFFICIENT EVENTS
  assign ofs_take  = ofs_event_s1 && ofs_pending;
  assign gain_take = gain_event_s2 && gain_pending;
  assign ofs_use   = ofs_take ? ofs_pending_value : ofs_active;
  assign gain_use  = gain_take ? gain_pending_value : gain_active;
  assign gain_high = PARTIAL_W'($signed(gain_use[GAIN_W-1:HALF_W]));
  assign gain_low  = PARTIAL_W'(gain_use[HALF_W-1:0]);

  // PENDING AND ACTIVE COEFFICIENTS
  // A write to a lane whose pending value is still valid overwrites it. The
  // loop never does this, and the checker flags it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofs_pending  <= 1'b0;
      gain_pending <= 1'b0;
      ofs_active   <= '0;
      gain_active  <= '0;
    end else begin
      if (ofs_wr || ofs_take) ofs_pending <= ofs_wr;
      if (gain_wr || gain_take) gain_pending <= gain_wr;
      if (ofs_take) ofs_active <= ofs_pending_value;
      if (gain_take) gain_active <= gain_pending_value;
    end
  end

  // Pending values are read only while their flag is set
  always_ff @(posedge clk) begin
    if (ofs_wr) ofs_pending_value <= ofs_val;
    if (gain_wr) gain_pending_value <= gain_val;
  end

  // STAGE 2: OFFSET
  // The data path never stalls, so data registers load on every cycle and
  // the valid bits of the unit qualify what they hold.
  always_ff @(posedge clk) begin
    ovr_s2 <= ovr_s1;
    scaled_s2 <= (SCALED_W'(code_s1) <<< SAMPLE_FRAC_W) - SCALED_W'($signed(ofs_use));
  end

  // STAGE 3: GAIN PARTIAL PRODUCTS
  // The gain is split into a signed high byte and an unsigned low byte, and
  // the two partial products are summed in stage 4 to keep half of the
  // multiply in each stage.
  always_ff @(posedge clk) begin
    ovr_s3 <= ovr_s2;
    scaled_s3 <= scaled_s2;
    partial_high_s3 <= PARTIAL_W'(scaled_s2) * gain_high;
    partial_low_s3 <= PARTIAL_W'(scaled_s2) * gain_low;
  end

  // STAGE 4: PRODUCT AND ROUNDING
  always_ff @(posedge clk) begin
    ovr_s4 <= ovr_s3;
    scaled_s4 <= scaled_s3;
    rounded_s4 <= ROUNDED_W'(((PRODUCT_W'(partial_high_s3) <<< HALF_W) +
                              PRODUCT_W'(partial_low_s3) + GAIN_ROUND) >>> GAIN_SHIFT);
  end

  // STAGE 5: GAIN ADD AND SATURATION
  assign sum_s4 = SUM_W'(scaled_s4) + SUM_W'(rounded_s4);

  always_ff @(posedge clk) begin
    if (sum_s4 > SAMPLE_MAX) begin
      sample_s5 <= SAMPLE_W'(SAMPLE_MAX);
      ovr_s5 <= 1'b1;
    end else if (sum_s4 < SAMPLE_MIN) begin
      sample_s5 <= SAMPLE_W'(SAMPLE_MIN);
      ovr_s5 <= 1'b1;
    end else begin
      sample_s5 <= SAMPLE_W'(sum_s4);
      ovr_s5 <= ovr_s4;
    end
  end

endmodule
