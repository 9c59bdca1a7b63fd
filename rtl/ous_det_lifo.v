// Beta LIFO of an engine: OUS_DET_STEPS entries of 16 state metrics, split
// over 64 x 64 1R1W RAM wrappers so that each maps to one register-file macro.
// A window in the up direction writes from address 0 upward and its forward
// pass reads back down to 0. A window in the down direction writes from the
// top downward and reads back up to the top. The pointers move one entry for
// each write or read, and a first write or read sets them from the direction.
module ous_det_lifo (
    clk,
    rst_n,
    lifo_wr_en,
    lifo_wr_first,
    lifo_wr_down,
    lifo_wr_data,
    lifo_rd_en,
    lifo_rd_first,
    lifo_rd_down,
    lifo_rd_count,
    lifo_rd_data
);

  `include "ous_det_defs.vh"

  localparam integer WORD_W = OUS_DET_STATES * OUS_DET_SM_W;
  localparam integer RAM_W = 64;
  localparam integer RAM_DEPTH = 1 << OUS_DET_STEP_AW;
  localparam integer BANKS = (WORD_W + RAM_W - 1) / RAM_W;
  localparam integer PAD_W = BANKS * RAM_W - WORD_W;
  localparam integer UNIT = 1;
  localparam [OUS_DET_STEP_AW-1:0] ADDR_ONE = UNIT[OUS_DET_STEP_AW-1:0];
  localparam [OUS_DET_STEP_AW-1:0] ADDR_TOP = {OUS_DET_STEP_AW{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire lifo_wr_en;
  input wire lifo_wr_first;
  input wire lifo_wr_down;
  input wire [WORD_W-1:0] lifo_wr_data;
  input wire lifo_rd_en;
  input wire lifo_rd_first;
  input wire lifo_rd_down;
  // The count is 1 to 64, and only its low bits set the first address
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [OUS_DET_STEP_AW:0] lifo_rd_count;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [WORD_W-1:0] lifo_rd_data;

  reg  [OUS_DET_STEP_AW-1:0] lifo_wr_ptr_q;
  reg  [OUS_DET_STEP_AW-1:0] lifo_rd_ptr_q;

  wire [OUS_DET_STEP_AW-1:0] lifo_wr_addr;
  wire [OUS_DET_STEP_AW-1:0] lifo_rd_addr;
  wire [OUS_DET_STEP_AW-1:0] lifo_rd_start;
  wire [    BANKS*RAM_W-1:0] lifo_ram_wr_data;
  // Bits above the metrics are padding when they do not fill the last RAM
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    BANKS*RAM_W-1:0] lifo_ram_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar bank;

  // Addresses
  assign lifo_wr_addr = lifo_wr_first ? (lifo_wr_down ? ADDR_TOP : {OUS_DET_STEP_AW{1'b0}}) :
      (lifo_wr_down ? lifo_wr_ptr_q - ADDR_ONE : lifo_wr_ptr_q + ADDR_ONE);

  assign lifo_rd_start = lifo_rd_down ? -lifo_rd_count[OUS_DET_STEP_AW-1:0] :
      lifo_rd_count[OUS_DET_STEP_AW-1:0] - ADDR_ONE;
  assign lifo_rd_addr = lifo_rd_first ? lifo_rd_start :
      (lifo_rd_down ? lifo_rd_ptr_q + ADDR_ONE : lifo_rd_ptr_q - ADDR_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lifo_wr_ptr_q <= {OUS_DET_STEP_AW{1'b0}};
      lifo_rd_ptr_q <= {OUS_DET_STEP_AW{1'b0}};
    end else begin
      if (lifo_wr_en) begin
        lifo_wr_ptr_q <= lifo_wr_addr;
      end
      if (lifo_rd_en) begin
        lifo_rd_ptr_q <= lifo_rd_addr;
      end
    end
  end

  // Metric RAMs
  generate
    if (PAD_W > 0) begin : g_pad
      assign lifo_ram_wr_data = {{PAD_W{1'b0}}, lifo_wr_data};
    end else begin : g_full
      assign lifo_ram_wr_data = lifo_wr_data;
    end

    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      ous_ram_1r1w #(
          .WIDTH (RAM_W),
          .DEPTH (RAM_DEPTH),
          .ADDR_W(OUS_DET_STEP_AW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (lifo_wr_en),
          .wr_addr(lifo_wr_addr),
          .wr_data(lifo_ram_wr_data[RAM_W*bank+:RAM_W]),
          .rd_en  (lifo_rd_en),
          .rd_addr(lifo_rd_addr),
          .rd_data(lifo_ram_rd_data[RAM_W*bank+:RAM_W])
      );
    end
  endgenerate

  assign lifo_rd_data = lifo_ram_rd_data[WORD_W-1:0];

endmodule
