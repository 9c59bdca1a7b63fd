// Output buffer of an engine: two slots of 16 rows of 8 lanes, so that a
// window's forward pass can write one slot while the window before it waits
// in the other for the in-order output. Slots are loaded, written and released
// in turn. The output unit sees the head slot, pops its rows at the read
// pointer and releases it, and lanes past the window's bauds read as 0.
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
    ob_room,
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
  localparam integer SLOTS = 2;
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
  output wire ob_room;
  output wire eng_ob_valid;
  output wire [ROW_CNT_W-1:0] eng_ob_rows;
  output wire [OB_DATA_W-1:0] eng_ob_data;
  output wire [OUS_DET_LEN_W-1:0] eng_ob_len;
  output wire [OUS_DET_KEEP_CNT_W-1:0] eng_ob_tail;
  output wire eng_ob_last;
  output wire [SAT_W-1:0] eng_ob_sat;
  input wire out_ob_pop;
  input wire out_ob_release;

  // Slots: next to load, being written, head
  reg                                    ob_load_slot_q;
  reg                                    ob_write_slot_q;
  reg                                    ob_head_slot_q;
  reg  [                      SLOTS-1:0] ob_valid_q;
  reg  [              OUS_DET_LEN_W-1:0] ob_len_q        [             0:SLOTS-1];
  reg  [         OUS_DET_KEEP_CNT_W-1:0] ob_tail_q       [             0:SLOTS-1];
  reg  [                      SLOTS-1:0] ob_last_q;
  reg  [        OUS_DET_SHIFT_LLR_W-1:0] ob_shift_q      [             0:SLOTS-1];
  reg  [                  ROW_CNT_W-1:0] ob_rows_q       [             0:SLOTS-1];
  reg  [                      SAT_W-1:0] ob_sat_q        [             0:SLOTS-1];
  reg  [             OUS_DET_ROW_AW-1:0] ob_rd_ptr_q;

  // Rows, lane i of a row in [9i+8:9i] as {hard decision, LLR}
  reg  [                      ROW_W-1:0] ob_row_q        [0:SLOTS*OUS_DET_ROWS-1];

  wire [                      ROW_W-1:0] ob_row_read;
  wire [OUS_DET_LANES*OUS_DET_LLR_W-1:0] ob_read_llr;
  wire [              OUS_DET_LANES-1:0] ob_read_bit;
  wire [                      SAT_W-1:0] ob_sat_add;
  wire [                  ROW_CNT_W-1:0] ob_write_rows;
  wire [              OUS_DET_LEN_W-1:0] ob_write_len;
  // Only the row bits of the rounded-up length are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              OUS_DET_LEN_W-1:0] ob_write_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                   ob_write_done;
  wire [              OUS_DET_LEN_W-1:0] ob_head_len;

  genvar lane;
  integer slot;
  integer pair;

  assign ob_sat_add = {{(SAT_W - 1) {1'b0}}, llr_wr_sat[0]} + {{(SAT_W - 1) {1'b0}}, llr_wr_sat[1]};

  // The LLR unit still writes the last rows of a window when the next forward
  // pass starts, so the write slot moves on the row that completes the window
  // (ceil(L / 8) rows) and not on the load.
  assign ob_write_rows = ob_rows_q[ob_write_slot_q];
  assign ob_write_len = ob_len_q[ob_write_slot_q];
  assign ob_write_round = ob_write_len + {{(OUS_DET_LEN_W - OUS_DET_LANE_W) {1'b0}},
      {OUS_DET_LANE_W{1'b1}}};
  assign ob_write_done = llr_we && llr_wr_row_end &&
      (ob_write_rows + ROW_ONE == ob_write_round[OUS_DET_LEN_W-1:OUS_DET_LANE_W]);

  // Slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_load_slot_q  <= 1'b0;
      ob_write_slot_q <= 1'b0;
      ob_head_slot_q  <= 1'b0;
      ob_valid_q      <= {SLOTS{1'b0}};
      ob_last_q       <= {SLOTS{1'b0}};
      ob_rd_ptr_q     <= {OUS_DET_ROW_AW{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        ob_len_q[slot]   <= {OUS_DET_LEN_W{1'b0}};
        ob_tail_q[slot]  <= {OUS_DET_KEEP_CNT_W{1'b0}};
        ob_shift_q[slot] <= {OUS_DET_SHIFT_LLR_W{1'b0}};
        ob_rows_q[slot]  <= {ROW_CNT_W{1'b0}};
        ob_sat_q[slot]   <= {SAT_W{1'b0}};
      end
    end else begin
      if (ob_load) begin
        ob_load_slot_q <= !ob_load_slot_q;
      end
      if (ob_write_done) begin
        ob_write_slot_q <= !ob_write_slot_q;
      end
      if (out_ob_release) begin
        ob_head_slot_q <= !ob_head_slot_q;
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (ob_load && (ob_load_slot_q == slot[0])) begin
          ob_valid_q[slot] <= 1'b1;
          ob_len_q[slot]   <= ob_load_len;
          ob_tail_q[slot]  <= ob_load_tail;
          ob_last_q[slot]  <= ob_load_last;
          ob_shift_q[slot] <= ob_load_shift;
        end else if (out_ob_release && (ob_head_slot_q == slot[0])) begin
          ob_valid_q[slot] <= 1'b0;
        end

        if ((ob_load && (ob_load_slot_q == slot[0])) ||
            (out_ob_release && (ob_head_slot_q == slot[0]))) begin
          ob_rows_q[slot] <= {ROW_CNT_W{1'b0}};
          ob_sat_q[slot]  <= {SAT_W{1'b0}};
        end else if (llr_we && (ob_write_slot_q == slot[0])) begin
          ob_sat_q[slot] <= ob_sat_q[slot] + ob_sat_add;
          if (llr_wr_row_end) begin
            ob_rows_q[slot] <= ob_rows_q[slot] + ROW_ONE;
          end
        end
      end

      if (out_ob_release) begin
        ob_rd_ptr_q <= {OUS_DET_ROW_AW{1'b0}};
      end else if (out_ob_pop) begin
        ob_rd_ptr_q <= ob_rd_ptr_q + PTR_ONE;
      end
    end
  end

  // Row writes, two lanes a cycle
  always @(posedge clk) begin
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (llr_we && (llr_wr_pair == pair[PAIR_W-1:0])) begin
        ob_row_q[{
          ob_write_slot_q, llr_wr_row
        }][BAUDS*LANE_BITS_W*pair+:BAUDS*LANE_BITS_W] <= {
          llr_wr_bit[1],
          llr_wr_data[OUS_DET_LLR_W+:OUS_DET_LLR_W],
          llr_wr_bit[0],
          llr_wr_data[0+:OUS_DET_LLR_W]
        };
      end
    end
  end

  // Row at the read pointer, lanes past the window's bauds cleared
  assign ob_row_read = ob_row_q[{ob_head_slot_q, ob_rd_ptr_q}];
  assign ob_head_len = ob_len_q[ob_head_slot_q];

  generate
    for (lane = 0; lane < OUS_DET_LANES; lane = lane + 1) begin : g_lane
      localparam [OUS_DET_LANE_W-1:0] LANE = lane;
      wire [OUS_DET_LEN_W-1:0] baud = {
        {(OUS_DET_LEN_W - OUS_DET_ROW_AW - OUS_DET_LANE_W) {1'b0}}, ob_rd_ptr_q, LANE
      };
      wire in_window = (baud < ob_head_len);
      assign ob_read_llr[OUS_DET_LLR_W*lane+:OUS_DET_LLR_W] =
          ob_row_read[LANE_BITS_W*lane+:OUS_DET_LLR_W] & {OUS_DET_LLR_W{in_window}};
      assign ob_read_bit[lane] = ob_row_read[LANE_BITS_W*lane+OUS_DET_LLR_W] && in_window;
    end
  endgenerate

  assign ob_shift = ob_shift_q[ob_write_slot_q];
  assign ob_room = !ob_valid_q[ob_load_slot_q];
  assign eng_ob_valid = ob_valid_q[ob_head_slot_q];
  assign eng_ob_rows = ob_rows_q[ob_head_slot_q];
  assign eng_ob_data = {ob_read_bit, ob_read_llr};
  assign eng_ob_len = ob_head_len;
  assign eng_ob_tail = ob_tail_q[ob_head_slot_q];
  assign eng_ob_last = ob_last_q[ob_head_slot_q];
  assign eng_ob_sat = ob_sat_q[ob_head_slot_q];

endmodule
