// Test-plan cover points of the sync-mark detector: a mark on each edge of
// the window
module ous_sm_cov (
    clk,
    rst_n,
    tl_sf,
    cfg_sync_window,
    sm_found,
    sm_stamp_bidx
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] tl_sf;
  input logic [31:0] cfg_sync_window;
  input logic sm_found;
  input logic [OUS_BIDX_W-1:0] sm_stamp_bidx;

  // Window of the sector, captured at its start and carried to the verdict
  logic [31:0] window_in;
  logic [31:0] window_pipe[OUS_LAT_SM];

  assign window_in = (tl_sf[OUS_SF_START] && !tl_sf[OUS_SF_ZERR]) ? cfg_sync_window : window_pipe[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < OUS_LAT_SM; i++) window_pipe[i] <= '0;
    end else begin
      window_pipe[0] <= window_in;
      for (int i = 1; i < OUS_LAT_SM; i++) window_pipe[i] <= window_pipe[i-1];
    end
  end

  logic [15:0] first_baud;
  logic [15:0] window_length;
  logic [16:0] last_baud;

  assign first_baud = window_pipe[OUS_LAT_SM-1][OUS_SYNC_START_LSB+:16];
  assign window_length = window_pipe[OUS_LAT_SM-1][OUS_SYNC_LEN_LSB+:16];
  assign last_baud = {1'b0, first_baud} + {1'b0, window_length} - 17'd1;

  sync_first_baud :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sm_found && window_length != '0 && {1'b0, sm_stamp_bidx} == {1'b0, first_baud});

  sync_last_baud :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sm_found && window_length > 16'd1 && {1'b0, sm_stamp_bidx} == last_baud);

endmodule

bind ous_sm ous_sm_cov u_sm_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .tl_sf          (tl_sf),
    .cfg_sync_window(cfg_sync_window),
    .sm_found       (sm_found),
    .sm_stamp_bidx  (sm_stamp_bidx)
);
