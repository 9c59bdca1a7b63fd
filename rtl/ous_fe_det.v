// Thermal-asperity and dropout detectors of the front end
module ous_fe_det (
    clk,
    rst_n,
    fe_start_s1,
    cfg_ta_ctrl,
    cfg_dropout_ctrl,
    fe_raw_sum_s2,
    fe_umag_s2,
    fe_active_s2,
    fe_asp,
    fe_defect,
    fe_hold,
    fe_hold_event
);

  // The shared includes declare every width of the block, and the gain
  // reset value is an integer written as a 20-bit literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAW_SUM_W = OUS_TA_SUM_W - 1;
  localparam integer UMAG_W = OUS_FE_U_W - 1;
  localparam integer UMAG_BUS_W = OUS_LANES * UMAG_W;
  localparam integer COUNT_W = 8;
  localparam integer TA_THRESH_LSB = 0;
  localparam integer TA_HANG_LSB = 16;
  localparam integer DO_THRESH_LSB = 0;
  localparam integer DO_COUNT_LSB = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire fe_start_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the threshold and count fields are defined
  input wire [31:0] cfg_ta_ctrl;
  input wire [31:0] cfg_dropout_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RAW_SUM_W-1:0] fe_raw_sum_s2;
  input wire [UMAG_BUS_W-1:0] fe_umag_s2;
  input wire fe_active_s2;
  output reg fe_asp;
  output reg fe_defect;
  output reg fe_hold;
  output reg fe_hold_event;

  integer i;

  // Capture on the start beat
  reg [OUS_TA_SUM_W-1:0] fe_ta_thresh;
  reg [COUNT_W-1:0] fe_ta_hang;
  reg [OUS_DO_SUM_W-1:0] fe_do_thresh;
  reg [COUNT_W-1:0] fe_do_need;
  wire [COUNT_W-1:0] fe_do_count;

  assign fe_do_count = cfg_dropout_ctrl[DO_COUNT_LSB+:COUNT_W];

  // A count of 0 acts as 1. We keep the count minus one so that the run
  // compare in stage 2 needs no adder.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ta_thresh <= {OUS_TA_SUM_W{1'b0}};
      fe_ta_hang   <= {COUNT_W{1'b0}};
      fe_do_thresh <= {OUS_DO_SUM_W{1'b0}};
      fe_do_need   <= {COUNT_W{1'b0}};
    end else if (fe_start_s1) begin
      fe_ta_thresh <= cfg_ta_ctrl[TA_THRESH_LSB+:OUS_TA_SUM_W];
      fe_ta_hang   <= cfg_ta_ctrl[TA_HANG_LSB+:COUNT_W];
      fe_do_thresh <= cfg_dropout_ctrl[DO_THRESH_LSB+:OUS_DO_SUM_W];
      fe_do_need   <= (fe_do_count == {COUNT_W{1'b0}}) ? {COUNT_W{1'b0}} : fe_do_count - 1'b1;
    end
  end

  // Two-beat moving sum
  reg [RAW_SUM_W-1:0] fe_raw_sum_s3;
  wire [OUS_TA_SUM_W-1:0] fe_ta_sum;
  wire [OUS_TA_SUM_W-1:0] fe_ta_neg;
  wire [OUS_TA_SUM_W-1:0] fe_ta_mag;
  wire fe_exceed;

  assign fe_ta_sum = {fe_raw_sum_s2[RAW_SUM_W-1], fe_raw_sum_s2} +
      {fe_raw_sum_s3[RAW_SUM_W-1], fe_raw_sum_s3};
  assign fe_ta_neg = {OUS_TA_SUM_W{1'b0}} - fe_ta_sum;
  assign fe_ta_mag = fe_ta_sum[OUS_TA_SUM_W-1] ? fe_ta_neg : fe_ta_sum;
  assign fe_exceed = (fe_ta_thresh != {OUS_TA_SUM_W{1'b0}}) & (fe_ta_mag > fe_ta_thresh);

  // Asperity hangover
  reg [COUNT_W-1:0] fe_hang_cnt;
  wire fe_asp_next;

  assign fe_asp_next = fe_exceed | (fe_hang_cnt != {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_raw_sum_s3 <= {RAW_SUM_W{1'b0}};
      fe_hang_cnt   <= {COUNT_W{1'b0}};
    end else begin
      fe_raw_sum_s3 <= fe_raw_sum_s2;
      if (fe_exceed) begin
        fe_hang_cnt <= fe_ta_hang;
      end else if (fe_hang_cnt != {COUNT_W{1'b0}}) begin
        fe_hang_cnt <= fe_hang_cnt - 1'b1;
      end
    end
  end

  // Pre-gain magnitude
  reg [OUS_DO_SUM_W-1:0] fe_do_sum;
  wire fe_low;

  always @(*) begin
    fe_do_sum = {OUS_DO_SUM_W{1'b0}};
    for (i = 0; i < OUS_LANES; i = i + 1) begin
      fe_do_sum = fe_do_sum + {{(OUS_DO_SUM_W - UMAG_W) {1'b0}}, fe_umag_s2[i*UMAG_W+:UMAG_W]};
    end
  end

  assign fe_low = (fe_do_thresh != {OUS_DO_SUM_W{1'b0}}) & (fe_do_sum < fe_do_thresh);

  // Dropout run
  reg [COUNT_W-1:0] fe_low_run;
  wire fe_defect_next;

  assign fe_defect_next = fe_low & (fe_low_run >= fe_do_need);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_low_run <= {COUNT_W{1'b0}};
    end else if (!fe_low) begin
      fe_low_run <= {COUNT_W{1'b0}};
    end else if (fe_low_run != COUNT_MAX) begin
      fe_low_run <= fe_low_run + 1'b1;
    end
  end

  // Flags of the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_asp <= 1'b0;
      fe_defect <= 1'b0;
      fe_hold <= 1'b0;
      fe_hold_event <= 1'b0;
    end else begin
      fe_asp <= fe_asp_next;
      fe_defect <= fe_defect_next;
      fe_hold <= fe_asp_next | fe_defect_next;
      fe_hold_event <= (fe_asp_next | fe_defect_next) & fe_active_s2;
    end
  end

endmodule
