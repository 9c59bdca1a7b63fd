// Ouessant-RC, single reader
module ous_1r (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [47:0] adc_data,
    input  wire        rd_gate,
    input  wire [ 3:0] zone_sel,
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire        apb_pready,
    output wire [31:0] apb_prdata,
    output wire        apb_pslverr,
    output wire        axis_tvalid,
    input  wire        axis_tready,
    output wire [63:0] axis_tdata,
    output wire [ 8:0] axis_tuser,
    output wire [ 7:0] axis_tkeep,
    output wire        axis_tlast,
    output wire [ 3:0] axis_tdest,
    output wire        irq
);

  ous_core #(
      .READERS(1)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_data   (adc_data),
      .rd_gate    (rd_gate),
      .zone_sel   (zone_sel),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata (axis_tdata),
      .axis_tuser (axis_tuser),
      .axis_tkeep (axis_tkeep),
      .axis_tlast (axis_tlast),
      .axis_tdest (axis_tdest),
      .irq        (irq)
  );

endmodule
