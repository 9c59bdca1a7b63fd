// Kogge-Stone adder, with an input that turns it into a - b.
// We write the carries out because synthesis makes a plain + in front of
// other logic into a ripple chain, which misses the cycle at our widths.
module ous_prefix_add #(
    parameter integer WIDTH = 16
) (
    a,
    b,
    subtract,
    sum,
    carry,
    sign
);

  input wire [WIDTH-1:0] a;
  input wire [WIDTH-1:0] b;
  input wire subtract;
  output reg [WIDTH-1:0] sum;
  output reg carry;
  output reg sign;

  reg [WIDTH-1:0] operand;
  reg [WIDTH-1:0] propagate;
  reg [WIDTH-1:0] gen;
  reg [WIDTH-1:0] gen_next;
  reg [WIDTH-1:0] prop;
  reg [WIDTH-1:0] prop_next;
  integer bit_index;
  integer span;

  // Subtract as a + ~b + 1, the 1 entering as the carry into bit 0
  always @(*) begin
    operand = subtract ? ~b : b;
    propagate = a ^ operand;
    gen = a & operand;
    gen[0] = gen[0] | (propagate[0] & subtract);
    prop = propagate;
    for (span = 1; span < WIDTH; span = span * 2) begin
      gen_next  = gen;
      prop_next = prop;
      for (bit_index = span; bit_index < WIDTH; bit_index = bit_index + 1) begin
        gen_next[bit_index]  = gen[bit_index] | (prop[bit_index] & gen[bit_index-span]);
        prop_next[bit_index] = prop[bit_index] & prop[bit_index-span];
      end
      gen  = gen_next;
      prop = prop_next;
    end
    sum   = propagate ^ {gen[WIDTH-2:0], subtract};
    carry = gen[WIDTH-1];
    sign  = sum[WIDTH-1];
  end

endmodule
