// Detector ports: stream handshakes, framing, sector conservation and reset
module ous_det_top_chk (
    clk,
    rst_n,
    det_rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tdest,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tkeep,
    m_axis_tlast,
    apb_pready,
    irq
);

  // The shared include names every width of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = OUS_DET_LANES;
  localparam integer BEAT_W = LANES * OUS_DET_LLR_W;

  input logic clk;
  input logic rst_n;
  input logic det_rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [BEAT_W-1:0] s_axis_tdata;
  input logic [OUS_DET_TUSER_W-1:0] s_axis_tuser;
  input logic [LANES-1:0] s_axis_tkeep;
  input logic s_axis_tlast;
  input logic [OUS_DET_TDEST_W-1:0] s_axis_tdest;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [BEAT_W-1:0] m_axis_tdata;
  input logic [OUS_DET_TUSER_W-1:0] m_axis_tuser;
  input logic [LANES-1:0] m_axis_tkeep;
  input logic m_axis_tlast;
  input logic apb_pready;
  input logic irq;

  // The properties follow the logic's own reset (det_rst_n) rather than
  // rst_n, which is low one edge earlier and may be low for a single edge.
  // The ports stay quiet one cycle after it rises.
  logic rst_after;
  always @(posedge clk) rst_after <= det_rst_n;

  logic quiet;
  assign quiet = !(det_rst_n && rst_after);

  // Lane masks of the output beat
  logic [BEAT_W-1:0] keep_mask_data;
  always_comb begin
    for (int i = 0; i < LANES; i++)
    keep_mask_data[OUS_DET_LLR_W*i+:OUS_DET_LLR_W] = {OUS_DET_LLR_W{m_axis_tkeep[i]}};
  end

  // Bauds of an input beat: 8 before TLAST, the low run of ones on TLAST
  function automatic int bauds_in(logic [LANES-1:0] keep, logic last);
    int r;
    if (!last) return LANES;
    r = 0;
    while (r < LANES && keep[r]) r++;
    return r;
  endfunction

  function automatic int ones(logic [LANES-1:0] keep);
    int n;
    n = 0;
    for (int i = 0; i < LANES; i++) n += keep[i];
    return n;
  endfunction

  // Sector conservation: counts of every input sector, compared in order
  // with the output sectors
  int in_bauds;
  int in_beats;
  int out_bauds;
  int out_beats;
  int fifo_bauds[$];
  int fifo_beats[$];
  bit first_after_reset;
  bit order_bad;
  bit first_bad;

  // Cleared in reset. A transfer taken at the edge that enters reset is
  // counted there and lost with the sectors in flight at the next edge,
  // and a mismatch it makes is never seen, as the checks are off in reset.
  always @(posedge clk) begin
    if (!det_rst_n) begin
      in_bauds  <= 0;
      in_beats  <= 0;
      out_bauds <= 0;
      out_beats <= 0;
      fifo_bauds.delete();
      fifo_beats.delete();
      first_after_reset <= 1'b1;
      order_bad <= 1'b0;
      first_bad <= 1'b0;
    end else begin
      order_bad <= 1'b0;
      first_bad <= 1'b0;
      if (s_axis_tvalid && s_axis_tready) begin
        if (s_axis_tlast) begin
          fifo_bauds.push_back(in_bauds + bauds_in(s_axis_tkeep, 1'b1));
          fifo_beats.push_back(in_beats + 1);
          in_bauds <= 0;
          in_beats <= 0;
        end else begin
          in_bauds <= in_bauds + LANES;
          in_beats <= in_beats + 1;
        end
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tlast) begin
          if (fifo_bauds.size() == 0) order_bad <= 1'b1;
          else begin
            if (fifo_bauds.pop_front() != out_bauds + ones(m_axis_tkeep)) order_bad <= 1'b1;
            if (fifo_beats.pop_front() != out_beats + 1) order_bad <= 1'b1;
          end
          if (first_after_reset && !m_axis_tuser[OUS_DET_BAD_BIT]) first_bad <= 1'b1;
          first_after_reset <= 1'b0;
          out_bauds <= 0;
          out_beats <= 0;
        end else begin
          out_bauds <= out_bauds + ones(m_axis_tkeep);
          out_beats <= out_beats + 1;
        end
      end
    end
  end

  // Reset: the logic enters and leaves reset at the second edge after
  // rst_n falls or rises, and no transfer is accepted or offered in reset
  // and the cycle after
  a_rst_sync :
  assert property (@(posedge clk) det_rst_n === $past(rst_n, 2));

  a_quiet_in_reset :
  assert property (@(posedge clk) quiet |-> !s_axis_tready && !m_axis_tvalid && !m_axis_tlast &&
                   !apb_pready && !irq);

  // Input handshake, kept by the source
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  a_in_payload_stable :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tkeep, s_axis_tlast, s_axis_tdest}
  ));

  a_in_ready_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(s_axis_tready));

  // Output handshake
  a_out_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(m_axis_tvalid));

  a_out_valid_held :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_out_payload_stable :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tkeep, m_axis_tlast}
  ));

  // Output beat format
  a_out_keep_contiguous :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      m_axis_tvalid |-> ((m_axis_tkeep + 1'b1) & m_axis_tkeep) == '0);

  a_out_keep_full :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      m_axis_tvalid && !m_axis_tlast |-> &m_axis_tkeep);

  a_out_lanes_clear :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      m_axis_tvalid |-> (m_axis_tdata & ~keep_mask_data) == '0 &&
      (m_axis_tuser[LANES-1:0] & ~m_axis_tkeep) == '0);

  a_out_bad_on_last :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      m_axis_tvalid && !m_axis_tlast |-> !m_axis_tuser[OUS_DET_BAD_BIT]);

  a_out_no_min_llr :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1)
      m_axis_tvalid |-> !(m_axis_tdata[7:0] == 8'h80 || m_axis_tdata[15:8] == 8'h80 ||
                          m_axis_tdata[23:16] == 8'h80 || m_axis_tdata[31:24] == 8'h80 ||
                          m_axis_tdata[39:32] == 8'h80 || m_axis_tdata[47:40] == 8'h80 ||
                          m_axis_tdata[55:48] == 8'h80 || m_axis_tdata[63:56] == 8'h80));

  // Sectors: one out for every one in, same bauds and beats, in order
  a_sector_conserved :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1) !order_bad);

  a_first_sector_bad :
  assert property (@(posedge clk) disable iff (det_rst_n !== 1'b1) !first_bad);

endmodule

bind ous_det ous_det_top_chk u_det_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .det_rst_n    (det_rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tdest (s_axis_tdest),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .apb_pready   (apb_pready),
    .irq          (irq)
);

bind ous_det ous_port_hold_chk #(
    .WIDTH (119),
    .FIELDS("s_axis_tready:1 m_axis_tvalid:1 m_axis_tdata:64 m_axis_tuser:9 m_axis_tkeep:8 m_axis_tlast:1 apb_pready:1 apb_prdata:32 apb_pslverr:1 irq:1")
) u_port_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_outputs({s_axis_tready, m_axis_tvalid, m_axis_tdata, m_axis_tuser, m_axis_tkeep,
                   m_axis_tlast, apb_pready, apb_prdata, apb_pslverr, irq})
);
