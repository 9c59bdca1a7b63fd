// Fractionally spaced equalizer of one reader. Every beat the 8 lanes each
// form a 16-tap dot product over the current FE beat and the 15 samples
// before it. The input beat is registered together with the tap capture, so
// a start beat multiplies with its new taps from the first stage on, even
// where its window reaches into the previous sector. The taps themselves
// live in the LMS unit, which adapts them from the slicer's error sign.
module ous_fse #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    fe_data,
    fe_sf,
    fe_hold,
    cfg_fse_taps,
    cfg_fse_ctrl,
    cfg_fse_flip,
    tl_lms_valid,
    tl_lms_err_neg,
    tl_lms_lane,
    tl_lms_mu,
    fse_data,
    fse_sf,
    fse_hold,
    fse_taps,
    fse_end
);

  // The shared includes declare every width of the block, and the gain
  // reset value is an integer written as a 20-bit literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FE_BUS_W = OUS_LANES * OUS_FE_W;
  localparam integer FSE_BUS_W = OUS_LANES * OUS_FSE_W;
  localparam integer TAPS_W = OUS_FSE_TAPS * OUS_TAP_W;
  localparam integer OLD_W = (OUS_FSE_TAPS - 1 - OUS_LANES) * OUS_FE_W;
  localparam integer WINDOW_W = OUS_FSE_TAPS * OUS_FE_W;
  localparam integer HISTORY_W = FE_BUS_W + OLD_W;
  localparam integer LINE_W = FE_BUS_W + HISTORY_W;
  localparam integer FLAG_STAGES = 3;
  localparam integer POS_W = (READERS == 2) ? OUS_LANE_W + 1 : OUS_LANE_W;

  input wire clk;
  input wire rst_n;
  input wire [FE_BUS_W-1:0] fe_data;
  input wire [OUS_SF_W-1:0] fe_sf;
  input wire fe_hold;
  input wire [TAPS_W-1:0] cfg_fse_taps;
  input wire [31:0] cfg_fse_ctrl;
  input wire cfg_fse_flip;
  input wire tl_lms_valid;
  input wire tl_lms_err_neg;
  input wire [POS_W-1:0] tl_lms_lane;
  input wire [OUS_MU_W-1:0] tl_lms_mu;
  output wire [FSE_BUS_W-1:0] fse_data;
  output wire [OUS_SF_W-1:0] fse_sf;
  output wire fse_hold;
  output wire [TAPS_W-1:0] fse_taps;
  output wire fse_end;

  genvar lane;

  // Input beat and history, oldest sample in the low bits
  reg [FE_BUS_W-1:0] fse_cur_s1;
  reg [HISTORY_W-1:0] fse_hist_s1;
  wire [LINE_W-1:0] fse_line_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fse_cur_s1  <= {FE_BUS_W{1'b0}};
      fse_hist_s1 <= {HISTORY_W{1'b0}};
    end else begin
      fse_cur_s1  <= fe_data;
      fse_hist_s1 <= {fse_cur_s1, fse_hist_s1[HISTORY_W-1:HISTORY_W-OLD_W]};
    end
  end

  assign fse_line_s1 = {fse_cur_s1, fse_hist_s1};

  // Taps and their adaptation
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire fse_lms_apply;
  /* verilator lint_on UNUSEDSIGNAL */

  ous_fse_lms #(
      .READERS(READERS)
  ) u_lms (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_sf         (fe_sf),
      .fse_cur_s1    (fse_cur_s1),
      .cfg_fse_taps  (cfg_fse_taps),
      .cfg_fse_ctrl  (cfg_fse_ctrl),
      .cfg_fse_flip  (cfg_fse_flip),
      .tl_lms_valid  (tl_lms_valid),
      .tl_lms_err_neg(tl_lms_err_neg),
      .tl_lms_lane   (tl_lms_lane),
      .tl_lms_mu     (tl_lms_mu),
      .fse_taps      (fse_taps),
      .fse_lms_apply (fse_lms_apply)
  );

  // Lane i sees the 16 samples ending with lane i of the current beat
  generate
    for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_lane
      ous_fse_lane u_lane (
          .clk          (clk),
          .fse_window_s1(fse_line_s1[lane*OUS_FE_W+:WINDOW_W]),
          .fse_taps     (fse_taps),
          .fse_y        (fse_data[lane*OUS_FSE_W+:OUS_FSE_W])
      );
    end
  endgenerate

  // Flags, four stages like the data
  reg [OUS_SF_W-1:0] fse_sf_s1;
  reg fse_hold_s1;
  reg [FLAG_STAGES*OUS_SF_W-1:0] fse_sf_line;
  reg [FLAG_STAGES-1:0] fse_hold_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fse_sf_s1 <= {OUS_SF_W{1'b0}};
      fse_hold_s1 <= 1'b0;
      fse_sf_line <= {(FLAG_STAGES * OUS_SF_W) {1'b0}};
      fse_hold_line <= {FLAG_STAGES{1'b0}};
    end else begin
      fse_sf_s1 <= fe_sf;
      fse_hold_s1 <= fe_hold;
      fse_sf_line <= {fse_sf_line[(FLAG_STAGES-1)*OUS_SF_W-1:0], fse_sf_s1};
      fse_hold_line <= {fse_hold_line[FLAG_STAGES-2:0], fse_hold_s1};
    end
  end

  assign fse_sf   = fse_sf_line[FLAG_STAGES*OUS_SF_W-1-:OUS_SF_W];
  assign fse_end  = fse_sf_s1[OUS_SF_END];
  assign fse_hold = fse_hold_line[FLAG_STAGES-1];

endmodule
