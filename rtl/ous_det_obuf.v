// Output buffer of an engine: the LLRs and hard decisions of one window in
// 16 rows of 8 lanes. A window enters at the start of its forward pass, the
// LLR unit writes two lanes a cycle in baud order, and the output unit pops
// the rows at the read pointer and releases the window when it is done.
// Lanes past the window's bauds read as 0.
module ous_det_obuf (
    clk,
    rst_n,
    ob_load,
    ob_load_len,
    ob_load_tail,
    ob_load_last,
    ob_load_shift,
    llr_we,
    llr_wr_row,
    llr_wr_pair,
    llr_wr_row_end,
    llr_wr_data,
    llr_wr_bit,
    llr_wr_sat,
    ob_shift,
    eng_ob_valid,
    eng_ob_rows,
    eng_ob_data,
    eng_ob_len,
    eng_ob_tail,
    eng_ob_last,
    eng_ob_sat,
    out_ob_pop,
    out_ob_release
);

  `include "ous_det_defs.vh"

  localparam integer BAUDS = 2;
  localparam integer PAIR_W = OUS_DET_LANE_W - 1;
  localparam integer PAIRS = OUS_DET_LANES / BAUDS;
  localparam integer LANE_BITS_W = OUS_DET_LLR_W + 1;
  localparam integer ROW_W = OUS_DET_LANES * LANE_BITS_W;
  localparam integer ROW_CNT_W = OUS_DET_ROW_AW + 1;
  localparam integer SAT_W = OUS_DET_LEN_W;
  localparam integer OB_DATA_W = OUS_DET_LANES * OUS_DET_LLR_W + OUS_DET_LANES;
  localparam integer UNIT = 1;
  localparam [ROW_CNT_W-1:0] ROW_ONE = UNIT[ROW_CNT_W-1:0];
  localparam [OUS_DET_ROW_AW-1:0] PTR_ONE = UNIT[OUS_DET_ROW_AW-1:0];

  input wire clk;
  input wire rst_n;
  input wire ob_load;
  input wire [OUS_DET_LEN_W-1:0] ob_load_len;
  input wire [OUS_DET_KEEP_CNT_W-1:0] ob_load_tail;
  input wire ob_load_last;
  input wire [OUS_DET_SHIFT_LLR_W-1:0] ob_load_shift;
  input wire llr_we;
  input wire [OUS_DET_ROW_AW-1:0] llr_wr_row;
  input wire [PAIR_W-1:0] llr_wr_pair;
  input wire llr_wr_row_end;
  input wire [BAUDS*OUS_DET_LLR_W-1:0] llr_wr_data;
  input wire [BAUDS-1:0] llr_wr_bit;
  input wire [BAUDS-1:0] llr_wr_sat;
  output wire [OUS_DET_SHIFT_LLR_W-1:0] ob_shift;
  output wire eng_ob_valid;
  output wire [ROW_CNT_W-1:0] eng_ob_rows;
  output wire [OB_DATA_W-1:0] eng_ob_data;
  output wire [OUS_DET_LEN_W-1:0] eng_ob_len;
  output wire [OUS_DET_KEEP_CNT_W-1:0] eng_ob_tail;
  output wire eng_ob_last;
  output wire [SAT_W-1:0] eng_ob_sat;
  input wire out_ob_pop;
  input wire out_ob_release;

  // Window held
  reg                                    ob_valid_q;
  reg  [              OUS_DET_LEN_W-1:0] ob_len_q;
  reg  [         OUS_DET_KEEP_CNT_W-1:0] ob_tail_q;
  reg                                    ob_last_q;
  reg  [        OUS_DET_SHIFT_LLR_W-1:0] ob_shift_q;
  reg  [                  ROW_CNT_W-1:0] ob_rows_q;
  reg  [             OUS_DET_ROW_AW-1:0] ob_rd_ptr_q;
  reg  [                      SAT_W-1:0] ob_sat_q;

  // Rows, lane i of a row in [9i+8:9i] as {hard decision, LLR}
  reg  [                      ROW_W-1:0] ob_row_q    [0:OUS_DET_ROWS-1];

  wire [                      ROW_W-1:0] ob_row_read;
  wire [OUS_DET_LANES*OUS_DET_LLR_W-1:0] ob_read_llr;
  wire [              OUS_DET_LANES-1:0] ob_read_bit;
  wire [                      SAT_W-1:0] ob_sat_add;

  genvar lane;
  integer slot;

  assign ob_sat_add = {{(SAT_W - 1) {1'b0}}, llr_wr_sat[0]} + {{(SAT_W - 1) {1'b0}}, llr_wr_sat[1]};

  // Window state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_valid_q  <= 1'b0;
      ob_len_q    <= {OUS_DET_LEN_W{1'b0}};
      ob_tail_q   <= {OUS_DET_KEEP_CNT_W{1'b0}};
      ob_last_q   <= 1'b0;
      ob_shift_q  <= {OUS_DET_SHIFT_LLR_W{1'b0}};
      ob_rows_q   <= {ROW_CNT_W{1'b0}};
      ob_rd_ptr_q <= {OUS_DET_ROW_AW{1'b0}};
      ob_sat_q    <= {SAT_W{1'b0}};
    end else begin
      if (ob_load) begin
        ob_valid_q <= 1'b1;
        ob_len_q   <= ob_load_len;
        ob_tail_q  <= ob_load_tail;
        ob_last_q  <= ob_load_last;
        ob_shift_q <= ob_load_shift;
      end else if (out_ob_release) begin
        ob_valid_q <= 1'b0;
      end

      if (ob_load || out_ob_release) begin
        ob_rows_q <= {ROW_CNT_W{1'b0}};
        ob_sat_q  <= {SAT_W{1'b0}};
      end else if (llr_we) begin
        ob_sat_q <= ob_sat_q + ob_sat_add;
        if (llr_wr_row_end) begin
          ob_rows_q <= ob_rows_q + ROW_ONE;
        end
      end

      if (ob_load || out_ob_release) begin
        ob_rd_ptr_q <= {OUS_DET_ROW_AW{1'b0}};
      end else if (out_ob_pop) begin
        ob_rd_ptr_q <= ob_rd_ptr_q + PTR_ONE;
      end
    end
  end

  // Row writes, two lanes a cycle
  always @(posedge clk) begin
    for (slot = 0; slot < PAIRS; slot = slot + 1) begin
      if (llr_we && (llr_wr_pair == slot[PAIR_W-1:0])) begin
        ob_row_q[llr_wr_row][BAUDS*LANE_BITS_W*slot+:BAUDS*LANE_BITS_W] <= {
          llr_wr_bit[1],
          llr_wr_data[OUS_DET_LLR_W+:OUS_DET_LLR_W],
          llr_wr_bit[0],
          llr_wr_data[0+:OUS_DET_LLR_W]
        };
      end
    end
  end

  // Row at the read pointer, lanes past the window's bauds cleared
  assign ob_row_read = ob_row_q[ob_rd_ptr_q];

  generate
    for (lane = 0; lane < OUS_DET_LANES; lane = lane + 1) begin : g_lane
      localparam [OUS_DET_LANE_W-1:0] LANE = lane;
      wire [OUS_DET_LEN_W-1:0] baud = {
        {(OUS_DET_LEN_W - OUS_DET_ROW_AW - OUS_DET_LANE_W) {1'b0}}, ob_rd_ptr_q, LANE
      };
      wire in_window = (baud < ob_len_q);
      assign ob_read_llr[OUS_DET_LLR_W*lane+:OUS_DET_LLR_W] =
          ob_row_read[LANE_BITS_W*lane+:OUS_DET_LLR_W] & {OUS_DET_LLR_W{in_window}};
      assign ob_read_bit[lane] = ob_row_read[LANE_BITS_W*lane+OUS_DET_LLR_W] && in_window;
    end
  endgenerate

  assign ob_shift = ob_shift_q;
  assign eng_ob_valid = ob_valid_q;
  assign eng_ob_rows = ob_rows_q;
  assign eng_ob_data = {ob_read_bit, ob_read_llr};
  assign eng_ob_len = ob_len_q;
  assign eng_ob_tail = ob_tail_q;
  assign eng_ob_last = ob_last_q;
  assign eng_ob_sat = ob_sat_q;

endmodule
