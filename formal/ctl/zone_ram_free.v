// Zone table for the staging proofs: a RAM whose read data is any value.
// The proof script turns the undriven read data into a free input, which
// stands for every possible table content at once.
module ous_ram_1p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ WIDTH-1:0] rdata
);

endmodule
