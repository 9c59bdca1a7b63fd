// Equalizer tap snapshot registers: LMS_SNAP and the LMS_TAP words.
// A snapshot copies the taps of every reader in one cycle, either when a
// TAKE write completes or, with AT_END, when the next end beat is in the
// equalizer's first stage. Read data is built from the next values, as in
// the rest of the register file.
module ous_ctl_snap #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pready,
    apb_pslverr,
    fse_taps,
    fse_end,
    ctl_snap_hit,
    ctl_snap_ro,
    ctl_snap_rdata
);

  // The shared includes hold every width of the block, and one integer is
  // written as a sized literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAPS_W = OUS_FSE_TAPS * OUS_TAP_W;
  localparam integer SNAP_W = READERS * TAPS_W;
  localparam integer WORD_AW = 3;
  localparam integer BLOCK_LSB = WORD_AW + 2;
  localparam integer BLOCK_W = OUS_APB_AW - BLOCK_LSB;
  localparam [BLOCK_W-1:0] BLOCK_TAP0 = OUS_REG_LMS_TAP0[OUS_APB_AW-1:BLOCK_LSB];
  localparam integer HALF_PAD = 16 - OUS_TAP_W;

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [OUS_APB_AW-1:0] apb_paddr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only byte 0 of LMS_SNAP has fields
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire apb_pready;
  input wire apb_pslverr;
  input wire [SNAP_W-1:0] fse_taps;
  input wire fse_end;
  output reg ctl_snap_hit;
  output reg ctl_snap_ro;
  output reg [31:0] ctl_snap_rdata;

  reg ctl_snap_pending;
  reg ctl_snap_at_end;
  reg ctl_snap_done;
  reg [SNAP_W-1:0] ctl_snap_taps;

  // Request write, in its completion cycle
  wire ctl_snap_write = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
      (apb_paddr == OUS_REG_LMS_SNAP) && apb_pstrb[0];
  wire ctl_snap_take = apb_pwdata[OUS_SNAP_TAKE];
  wire ctl_snap_defer = apb_pwdata[OUS_SNAP_AT_END];

  // Snapshot now, or at the end beat of a pending request
  wire ctl_snap_capture = (ctl_snap_write && ctl_snap_take && !ctl_snap_defer) ||
      (ctl_snap_pending && ctl_snap_at_end && fse_end);

  wire ctl_snap_pending_next = ctl_snap_write ? (ctl_snap_take && ctl_snap_defer) :
      (ctl_snap_pending && !ctl_snap_capture);
  wire ctl_snap_at_end_next = ctl_snap_pending_next &&
      (ctl_snap_write ? ctl_snap_defer : ctl_snap_at_end);
  wire ctl_snap_done_next = ctl_snap_capture ||
      (ctl_snap_done && !(ctl_snap_write && ctl_snap_take));
  wire [SNAP_W-1:0] ctl_snap_taps_next = ctl_snap_capture ? fse_taps : ctl_snap_taps;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_snap_pending <= 1'b0;
      ctl_snap_at_end <= 1'b0;
      ctl_snap_done <= 1'b0;
      ctl_snap_taps <= {SNAP_W{1'b0}};
    end else begin
      ctl_snap_pending <= ctl_snap_pending_next;
      ctl_snap_at_end <= ctl_snap_at_end_next;
      ctl_snap_done <= ctl_snap_done_next;
      ctl_snap_taps <= ctl_snap_taps_next;
    end
  end

  // Read decode, reader r at LMS_TAP0 + r * LMS_TAP_STRIDE
  wire [BLOCK_W-1:0] ctl_snap_block = apb_paddr[OUS_APB_AW-1:BLOCK_LSB];
  wire [WORD_AW-1:0] ctl_snap_word = apb_paddr[BLOCK_LSB-1:2];
  integer reader;

  always @(*) begin
    ctl_snap_hit   = 1'b0;
    ctl_snap_ro    = 1'b0;
    ctl_snap_rdata = 32'h0;
    if (apb_paddr == OUS_REG_LMS_SNAP) begin
      ctl_snap_hit = 1'b1;
      ctl_snap_rdata[OUS_SNAP_TAKE] = ctl_snap_pending_next;
      ctl_snap_rdata[OUS_SNAP_AT_END] = ctl_snap_at_end_next;
      ctl_snap_rdata[OUS_SNAP_DONE] = ctl_snap_done_next;
    end
    for (reader = 0; reader < READERS; reader = reader + 1) begin
      if (ctl_snap_block == BLOCK_TAP0 + reader[BLOCK_W-1:0]) begin
        ctl_snap_hit = 1'b1;
        ctl_snap_ro = 1'b1;
        ctl_snap_rdata = {
          {HALF_PAD{1'b0}},
          ctl_snap_taps_next[reader*TAPS_W+(2*ctl_snap_word+1)*OUS_TAP_W+:OUS_TAP_W],
          {HALF_PAD{1'b0}},
          ctl_snap_taps_next[reader*TAPS_W+2*ctl_snap_word*OUS_TAP_W+:OUS_TAP_W]
        };
      end
    end
  end

endmodule
