// Output FIFO: no overflow, no underflow, beats leave in order and unchanged
module ous_pck_fifo_chk #(
    parameter integer DATA_W = 64,
    parameter integer SIDE_W = 18,
    parameter integer ADDR_W = 6
) (
    clk,
    rst_n,
    pck_wr_en,
    pck_wr_data,
    pck_wr_side,
    pck_count,
    pck_rd_valid,
    pck_rd_ready,
    pck_rd_data,
    pck_rd_side
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer BEAT_W = DATA_W + SIDE_W;
  localparam [ADDR_W:0] FULL = 1 << ADDR_W;

  input logic clk;
  // The reset only disables the assertions and clears the model
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic pck_wr_en;
  input logic [DATA_W-1:0] pck_wr_data;
  input logic [SIDE_W-1:0] pck_wr_side;
  input logic [ADDR_W:0] pck_count;
  input logic pck_rd_valid;
  input logic pck_rd_ready;
  input logic [DATA_W-1:0] pck_rd_data;
  input logic [SIDE_W-1:0] pck_rd_side;

  // Model of the queue, indexed by the number of each write and read
  logic [BEAT_W-1:0] model[DEPTH];
  logic [ADDR_W:0] written;
  logic [ADDR_W:0] taken;

  wire read = pck_rd_valid && pck_rd_ready;
  wire [ADDR_W:0] held = written - taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      taken   <= '0;
    end else begin
      if (pck_wr_en) written <= written + 1'b1;
      if (read) taken <= taken + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pck_wr_en) model[written[ADDR_W-1:0]] <= {pck_wr_data, pck_wr_side};
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_count == FULL |-> !pck_wr_en);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_rd_valid |-> pck_count != '0);

  a_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pck_count == held && pck_count <= FULL);

  a_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read |-> {pck_rd_data, pck_rd_side} == model[taken[ADDR_W-1:0]]);

  c_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_count == FULL && read);

endmodule

bind ous_pck_fifo ous_pck_fifo_chk #(
    .DATA_W(DATA_W),
    .SIDE_W(SIDE_W),
    .ADDR_W(ADDR_W)
) u_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pck_wr_en   (pck_wr_en),
    .pck_wr_data (pck_wr_data),
    .pck_wr_side (pck_wr_side),
    .pck_count   (pck_count),
    .pck_rd_valid(pck_rd_valid),
    .pck_rd_ready(pck_rd_ready),
    .pck_rd_data (pck_rd_data),
    .pck_rd_side (pck_rd_side)
);
