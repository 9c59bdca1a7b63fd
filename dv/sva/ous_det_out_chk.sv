// Output unit: order pops, row pops and releases, output FIFO and reports
module ous_det_out_chk (
    clk,
    rst_n,
    ord_valid,
    out_ord_pop,
    eng_ob_valid,
    eng_ob_rows,
    eng_ob_len,
    out_ob_pop,
    out_ob_release,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tkeep,
    m_axis_tlast,
    out_sec_done,
    beat_valid_b,
    beat_word_b,
    out_count
);

  // The shared includes name every width of the detector, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = OUS_DET_LANES;
  localparam integer BEAT_W = OUS_DET_LANES * OUS_DET_LLR_W;
  localparam integer ENGINES = OUS_DET_ENGINES;
  localparam integer LEN_W = OUS_DET_LEN_W;
  localparam integer ROWS_W = OUS_DET_ROW_AW + 1;
  localparam integer OUT_W = BEAT_W + OUS_DET_TUSER_W + LANES + 1;
  localparam integer TALLY_W = 32;
  localparam [OUS_DET_OUT_AW:0] OUT_FULL = OUS_DET_OUT_DEPTH[OUS_DET_OUT_AW:0];

  input logic clk;
  // The reset only clears the models and disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic ord_valid;
  input logic out_ord_pop;
  input logic [ENGINES-1:0] eng_ob_valid;
  input logic [ENGINES*ROWS_W-1:0] eng_ob_rows;
  input logic [ENGINES*LEN_W-1:0] eng_ob_len;
  input logic [ENGINES-1:0] out_ob_pop;
  input logic [ENGINES-1:0] out_ob_release;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [BEAT_W-1:0] m_axis_tdata;
  input logic [OUS_DET_TUSER_W-1:0] m_axis_tuser;
  input logic [LANES-1:0] m_axis_tkeep;
  input logic m_axis_tlast;
  input logic out_sec_done;
  input logic beat_valid_b;
  input logic [OUT_W-1:0] beat_word_b;
  input logic [OUS_DET_OUT_AW:0] out_count;

  wire write_last = beat_valid_b && beat_word_b[OUT_W-1];

  // Sector ends written and reported
  logic [TALLY_W-1:0] lasts_written;
  logic [TALLY_W-1:0] sectors_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lasts_written <= '0;
      sectors_done  <= '0;
    end else begin
      lasts_written <= lasts_written + TALLY_W'(write_last);
      sectors_done  <= sectors_done + TALLY_W'(out_sec_done);
    end
  end

  a_order_pop_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_ord_pop |-> ord_valid);

  a_one_pop :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(
      out_ob_pop
  ) && $onehot0(
      out_ob_release
  ));

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      beat_valid_b |-> out_count != OUT_FULL);

  a_out_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tkeep, m_axis_tlast}
  ));

  a_report :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_sec_done == write_last && sectors_done == lasts_written);

  // Rows popped per engine since its last release
  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_eng
      logic [ROWS_W-1:0] popped;
      wire  [ LEN_W-1:0] len = eng_ob_len[e*LEN_W+:LEN_W];
      wire  [ROWS_W-1:0] rows = eng_ob_rows[e*ROWS_W+:ROWS_W];
      wire  [ LEN_W-1:0] rows_total = (len + LEN_W'(LANES - 1)) >> OUS_DET_LANE_W;
      wire  [ LEN_W-1:0] rows_read = LEN_W'(popped) + LEN_W'(out_ob_pop[e]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) popped <= '0;
        else if (out_ob_release[e]) popped <= '0;
        else if (out_ob_pop[e]) popped <= popped + 1'b1;
      end

      a_pop_written :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          out_ob_pop[e] |-> eng_ob_valid[e] && popped < rows);

      a_release_once :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          out_ob_release[e] |-> eng_ob_valid[e] && rows_read == rows_total ##1 !out_ob_release[e]);

      c_release :
      cover property (@(posedge clk) disable iff (rst_n !== 1'b1) out_ob_release[e]);
    end
  endgenerate

  c_out_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) out_count == OUT_FULL);

endmodule

bind ous_det_out ous_det_out_chk u_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ord_valid     (ord_valid),
    .out_ord_pop   (out_ord_pop),
    .eng_ob_valid  (eng_ob_valid),
    .eng_ob_rows   (eng_ob_rows),
    .eng_ob_len    (eng_ob_len),
    .out_ob_pop    (out_ob_pop),
    .out_ob_release(out_ob_release),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_axis_tlast  (m_axis_tlast),
    .out_sec_done  (out_sec_done),
    .beat_valid_b  (beat_valid_b),
    .beat_word_b   (beat_word_b),
    .out_count     (out_count)
);
