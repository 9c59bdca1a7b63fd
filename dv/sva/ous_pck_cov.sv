// Test-plan cover points of the packer, the FIFO and the stream
module ous_pck_cov (
    clk,
    rst_n,
    sm_slot_cnt,
    sm_sf,
    axis_tvalid,
    axis_tready,
    axis_tkeep,
    axis_tlast,
    pck_fifo_count,
    pck_pend_q,
    pck_overflow,
    pck_close_lost
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [OUS_FIFO_AW:0] FULL = 1 << OUS_FIFO_AW;
  localparam [OUS_PEND_W-1:0] PEND_MAX = {OUS_PEND_W{1'b1}};

  input logic clk;
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_CNT_W-1:0] sm_slot_cnt;
  input logic [OUS_SF_W-1:0] sm_sf;
  input logic axis_tvalid;
  input logic axis_tready;
  input logic [OUS_LANES-1:0] axis_tkeep;
  input logic axis_tlast;
  input logic [OUS_FIFO_AW:0] pck_fifo_count;
  input logic [OUS_PEND_W-1:0] pck_pend_q;
  input logic pck_overflow;
  input logic pck_close_lost;

  // Seven bauds into the packer in one cycle and none in the next
  logic seven_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seven_before <= 1'b0;
    else seven_before <= sm_sf[OUS_SF_ACTIVE] && sm_slot_cnt == OUS_CNT_W'(7);
  end

  seven_then_none :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) seven_before && sm_slot_cnt == '0);

  // FIFO, drops and pending closes
  fifo_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_fifo_count == FULL);

  overflow :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_overflow);

  pending_saturated :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_pend_q == PEND_MAX);

  close_lost :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_close_lost);

  // TLAST beats of every sample count, and one held by TREADY
  logic last_transfer;

  assign last_transfer = axis_tvalid && axis_tready && axis_tlast;

  tkeep0 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h00);
  tkeep1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h01);
  tkeep2 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h03);
  tkeep3 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h07);
  tkeep4 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h0F);
  tkeep5 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h1F);
  tkeep6 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h3F);
  tkeep7 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) last_transfer && axis_tkeep == 8'h7F);

  close_backpressure :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) axis_tvalid && axis_tlast && !axis_tready);

endmodule

bind ous_pck ous_pck_cov u_pck_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .sm_slot_cnt   (sm_slot_cnt),
    .sm_sf         (sm_sf),
    .axis_tvalid   (axis_tvalid),
    .axis_tready   (axis_tready),
    .axis_tkeep    (axis_tkeep),
    .axis_tlast    (axis_tlast),
    .pck_fifo_count(pck_fifo_count),
    .pck_pend_q    (pck_pend_q),
    .pck_overflow  (pck_overflow),
    .pck_close_lost(pck_close_lost)
);
