// Port outputs of both blocks, watched across the detector's reset edges
interface ous_chain_watch_if (
    input logic clk
);
  localparam int FIELDS = 20;
  localparam int WIDTH = 241;

  // ous_1r
  logic        fe_pready;
  logic [31:0] fe_prdata;
  logic        fe_pslverr;
  logic        fe_tvalid;
  logic [63:0] fe_tdata;
  logic [ 8:0] fe_tuser;
  logic [ 7:0] fe_tkeep;
  logic        fe_tlast;
  logic [ 3:0] fe_tdest;
  logic        fe_irq;

  // ous_det
  logic        det_tready;
  logic        det_tvalid;
  logic [63:0] det_tdata;
  logic [ 8:0] det_tuser;
  logic [ 7:0] det_tkeep;
  logic        det_tlast;
  logic        det_pready;
  logic [31:0] det_prdata;
  logic        det_pslverr;
  logic        det_irq;

  logic [WIDTH-1:0] outputs;
  assign outputs = {
    det_irq, det_pslverr, det_prdata, det_pready, det_tlast, det_tkeep, det_tuser, det_tdata,
    det_tvalid, det_tready,
    fe_irq, fe_tdest, fe_tlast, fe_tkeep, fe_tuser, fe_tdata, fe_tvalid, fe_pslverr, fe_prdata,
    fe_pready
  };

  // Fields of `outputs` from bit 0 up
  function automatic int field_width(int f);
    case (f)
      0: return 1;
      1: return 32;
      2: return 1;
      3: return 1;
      4: return 64;
      5: return 9;
      6: return 8;
      7: return 1;
      8: return 4;
      9: return 1;
      10: return 1;
      11: return 1;
      12: return 64;
      13: return 9;
      14: return 8;
      15: return 1;
      16: return 1;
      17: return 32;
      18: return 1;
      default: return 1;
    endcase
  endfunction

  function automatic string field_name(int f);
    case (f)
      0: return "ous_1r.apb_pready";
      1: return "ous_1r.apb_prdata";
      2: return "ous_1r.apb_pslverr";
      3: return "ous_1r.axis_tvalid";
      4: return "ous_1r.axis_tdata";
      5: return "ous_1r.axis_tuser";
      6: return "ous_1r.axis_tkeep";
      7: return "ous_1r.axis_tlast";
      8: return "ous_1r.axis_tdest";
      9: return "ous_1r.irq";
      10: return "ous_det.s_axis_tready";
      11: return "ous_det.m_axis_tvalid";
      12: return "ous_det.m_axis_tdata";
      13: return "ous_det.m_axis_tuser";
      14: return "ous_det.m_axis_tkeep";
      15: return "ous_det.m_axis_tlast";
      16: return "ous_det.apb_pready";
      17: return "ous_det.apb_prdata";
      18: return "ous_det.apb_pslverr";
      default: return "ous_det.irq";
    endcase
  endfunction

  // Names of the outputs that differ from `held`, with both values of the
  // one-bit ones
  function automatic string changed(logic [WIDTH-1:0] held);
    string names;
    int lsb;
    logic [WIDTH-1:0] now;
    names = "";
    lsb = 0;
    now = outputs;
    for (int f = 0; f < FIELDS; f++) begin
      int width;
      width = field_width(f);
      for (int i = lsb; i < lsb + width; i++)
      if (now[i] !== held[i]) begin
        if (width == 1) names = {names, $sformatf(" %s %b->%b", field_name(f), held[i], now[i])};
        else names = {names, " ", field_name(f)};
        break;
      end
      lsb += width;
    end
    return names;
  endfunction
endinterface
