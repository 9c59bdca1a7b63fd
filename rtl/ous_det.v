// Ouessant-RC soft detector
module ous_det (
    clk,
    rst_n,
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
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq
);

  // The shared includes name every width of the detector, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = OUS_DET_LANES;
  localparam integer BEAT_W = OUS_DET_LANES * OUS_DET_Z_W;
  localparam integer ROW_W = OUS_DET_LANES * (OUS_DET_LLR_W + 1);
  localparam integer CNT_W = OUS_DET_KEEP_CNT_W;
  localparam integer ENGINES = OUS_DET_ENGINES;
  localparam integer OFS_W = OUS_DET_BUF_AW;
  localparam integer LEN_W = OUS_DET_LEN_W;
  localparam integer SPAN_W = OUS_DET_SPAN_W;
  localparam integer ROWS_W = OUS_DET_ROW_AW + 1;
  localparam integer SET_BUS_W = OUS_DET_SETS * OUS_DET_PROF_BITS;
  localparam integer APB_DW = 32;
  localparam integer APB_SW = APB_DW / 8;
  localparam integer APB_PROT_W = 3;
  localparam integer INFO_W = 32;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [BEAT_W-1:0] s_axis_tdata;
  input wire [OUS_DET_TUSER_W-1:0] s_axis_tuser;
  input wire [LANES-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [OUS_DET_TDEST_W-1:0] s_axis_tdest;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [BEAT_W-1:0] m_axis_tdata;
  output wire [OUS_DET_TUSER_W-1:0] m_axis_tuser;
  output wire [LANES-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [OUS_DET_APB_AW-1:0] apb_paddr;
  input wire [APB_DW-1:0] apb_pwdata;
  input wire [APB_SW-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire apb_pready;
  output wire [APB_DW-1:0] apb_prdata;
  output wire apb_pslverr;
  output wire irq;

  wire                         det_rst_n;

  // Input unit to the engines
  wire [           BEAT_W-1:0] in_cap_data;
  wire [          ENGINES-1:0] in_cap_we;
  wire [    ENGINES*OFS_W-1:0] in_cap_ofs;
  wire [          ENGINES-1:0] in_win_open;
  wire                         in_win_first;
  wire                         in_win_set;
  wire                         in_win_zero;
  wire [          ENGINES-1:0] in_win_close;
  wire [    ENGINES*LEN_W-1:0] in_win_len;
  wire [   ENGINES*SPAN_W-1:0] in_win_span;
  wire [          ENGINES-1:0] in_win_pad;
  wire [          ENGINES-1:0] in_win_last;
  wire [    ENGINES*CNT_W-1:0] in_win_tail;
  wire [          ENGINES-1:0] in_win_cancel;
  wire [          ENGINES-1:0] eng_take;

  // Sector requests and reports
  wire                         in_sec_req;
  wire [  OUS_DET_TDEST_W-1:0] in_sec_prof;
  wire                         ctl_sec_grant;
  wire                         ctl_sec_set;
  wire                         ctl_sec_zero;
  wire                         in_sec_take;
  wire                         in_frame_err;
  wire [        SET_BUS_W-1:0] ctl_set_data;
  wire [     OUS_DET_SETS-1:0] ctl_set_ready;
  wire                         out_sec_done;
  wire [           INFO_W-1:0] out_sec_info;
  wire [OUS_DET_SAT_CNT_W-1:0] out_sec_sat;
  wire                         out_sec_set_use;
  wire                         out_sec_set;

  // Order FIFO
  wire                         ord_valid;
  wire [    OUS_DET_ORD_W-1:0] ord_data;
  wire                         out_ord_pop;

  // Output buffers
  wire [          ENGINES-1:0] eng_ob_valid;
  wire [   ENGINES*ROWS_W-1:0] eng_ob_rows;
  wire [    ENGINES*ROW_W-1:0] eng_ob_data;
  wire [    ENGINES*LEN_W-1:0] eng_ob_len;
  wire [    ENGINES*CNT_W-1:0] eng_ob_tail;
  wire [          ENGINES-1:0] eng_ob_last;
  wire [    ENGINES*LEN_W-1:0] eng_ob_sat;
  wire [          ENGINES-1:0] out_ob_pop;
  wire [          ENGINES-1:0] out_ob_release;

  ous_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(det_rst_n)
  );

  ous_det_in u_in (
      .clk          (clk),
      .rst_n        (det_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .in_cap_data  (in_cap_data),
      .in_cap_we    (in_cap_we),
      .in_cap_ofs   (in_cap_ofs),
      .in_win_open  (in_win_open),
      .in_win_first (in_win_first),
      .in_win_set   (in_win_set),
      .in_win_zero  (in_win_zero),
      .in_win_close (in_win_close),
      .in_win_len   (in_win_len),
      .in_win_span  (in_win_span),
      .in_win_pad   (in_win_pad),
      .in_win_last  (in_win_last),
      .in_win_tail  (in_win_tail),
      .in_win_cancel(in_win_cancel),
      .eng_take     (eng_take),
      .in_sec_req   (in_sec_req),
      .in_sec_prof  (in_sec_prof),
      .ctl_sec_grant(ctl_sec_grant),
      .ctl_sec_set  (ctl_sec_set),
      .ctl_sec_zero (ctl_sec_zero),
      .in_sec_take  (in_sec_take),
      .in_frame_err (in_frame_err),
      .ord_valid    (ord_valid),
      .ord_data     (ord_data),
      .out_ord_pop  (out_ord_pop)
  );

  ous_det_ctl u_ctl (
      .clk            (clk),
      .rst_n          (det_rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .in_sec_req     (in_sec_req),
      .in_sec_prof    (in_sec_prof),
      .ctl_sec_grant  (ctl_sec_grant),
      .ctl_sec_set    (ctl_sec_set),
      .ctl_sec_zero   (ctl_sec_zero),
      .in_sec_take    (in_sec_take),
      .in_frame_err   (in_frame_err),
      .ctl_set_data   (ctl_set_data),
      .ctl_set_ready  (ctl_set_ready),
      .out_sec_done   (out_sec_done),
      .out_sec_info   (out_sec_info),
      .out_sec_sat    (out_sec_sat),
      .out_sec_set_use(out_sec_set_use),
      .out_sec_set    (out_sec_set)
  );

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_eng
      ous_det_eng u_eng (
          .clk           (clk),
          .rst_n         (det_rst_n),
          .in_cap_data   (in_cap_data),
          .cap_we        (in_cap_we[e]),
          .cap_ofs       (in_cap_ofs[e*OFS_W+:OFS_W]),
          .win_open      (in_win_open[e]),
          .win_first     (in_win_first),
          .win_set       (in_win_set),
          .win_zero      (in_win_zero),
          .win_close     (in_win_close[e]),
          .win_len       (in_win_len[e*LEN_W+:LEN_W]),
          .win_span      (in_win_span[e*SPAN_W+:SPAN_W]),
          .win_pad       (in_win_pad[e]),
          .win_last      (in_win_last[e]),
          .win_tail      (in_win_tail[e*CNT_W+:CNT_W]),
          .win_cancel    (in_win_cancel[e]),
          .eng_take      (eng_take[e]),
          .ctl_set_data  (ctl_set_data),
          .ctl_set_ready (ctl_set_ready),
          .eng_ob_valid  (eng_ob_valid[e]),
          .eng_ob_rows   (eng_ob_rows[e*ROWS_W+:ROWS_W]),
          .eng_ob_data   (eng_ob_data[e*ROW_W+:ROW_W]),
          .eng_ob_len    (eng_ob_len[e*LEN_W+:LEN_W]),
          .eng_ob_tail   (eng_ob_tail[e*CNT_W+:CNT_W]),
          .eng_ob_last   (eng_ob_last[e]),
          .eng_ob_sat    (eng_ob_sat[e*LEN_W+:LEN_W]),
          .out_ob_pop    (out_ob_pop[e]),
          .out_ob_release(out_ob_release[e])
      );
    end
  endgenerate

  ous_det_out u_out (
      .clk            (clk),
      .rst_n          (det_rst_n),
      .ord_valid      (ord_valid),
      .ord_data       (ord_data),
      .out_ord_pop    (out_ord_pop),
      .eng_ob_valid   (eng_ob_valid),
      .eng_ob_rows    (eng_ob_rows),
      .eng_ob_data    (eng_ob_data),
      .eng_ob_len     (eng_ob_len),
      .eng_ob_tail    (eng_ob_tail),
      .eng_ob_last    (eng_ob_last),
      .eng_ob_sat     (eng_ob_sat),
      .out_ob_pop     (out_ob_pop),
      .out_ob_release (out_ob_release),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .out_sec_done   (out_sec_done),
      .out_sec_info   (out_sec_info),
      .out_sec_sat    (out_sec_sat),
      .out_sec_set_use(out_sec_set_use),
      .out_sec_set    (out_sec_set)
  );

endmodule
