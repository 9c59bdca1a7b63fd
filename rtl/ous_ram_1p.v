// One-port RAM wrapper with a one-cycle read.
// Arrays of flops by default. Under OUS_MACROS a 32-bit array larger than
// 4 kbit is built from fakeram7_256x32 macros, with the upper address bits
// picking the macro. Those macros have no simulation model, so simulation
// keeps the behavioural array whatever the define.
module ous_ram_1p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam integer MACRO_WORDS = 256;
  localparam integer MACRO_AW = 8;
  localparam integer FLOP_LIMIT = 4096;

  localparam [0:0] MACRO_FIT = (WIDTH == 32) && (DEPTH % MACRO_WORDS == 0) &&
      (WIDTH * DEPTH > FLOP_LIMIT);

`ifdef OUS_MACROS
`ifdef SYNTHESIS
  localparam [0:0] MACROS_ON = 1'b1;
`else
  localparam [0:0] MACROS_ON = 1'b0;
`endif
`else
  localparam [0:0] MACROS_ON = 1'b0;
`endif

  localparam [0:0] USE_MACROS = MACRO_FIT && MACROS_ON;

  generate
    if (USE_MACROS) begin : g_macro
      localparam integer MACROS = DEPTH / MACRO_WORDS;
      localparam integer SEL_W = (MACROS > 1) ? ADDR_W - MACRO_AW : 1;

      wire [WIDTH*MACROS-1:0] macro_rdata;
      wire [       SEL_W-1:0] macro_sel;
      reg  [       SEL_W-1:0] macro_sel_q;

      if (MACROS > 1) begin : g_sel
        assign macro_sel = addr[ADDR_W-1:MACRO_AW];
      end else begin : g_one
        assign macro_sel = 1'b0;
      end

      // Read select follows the access
      always @(posedge clk) begin
        if (en) begin
          macro_sel_q <= macro_sel;
        end
      end

      genvar m;
      for (m = 0; m < MACROS; m = m + 1) begin : g_bank
        fakeram7_256x32 u_ram (
            .clk    (clk),
            .ce_in  (en && (macro_sel == m)),
            .we_in  (we),
            .addr_in(addr[MACRO_AW-1:0]),
            .wd_in  (wdata),
            .rd_out (macro_rdata[WIDTH*m+:WIDTH])
        );
      end

      assign rdata = macro_rdata[WIDTH*macro_sel_q+:WIDTH];
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // Read returns the old word on a write, as the macro does
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
