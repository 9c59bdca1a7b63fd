// Radix-4 Booth digits {neg, two, one} of a two's complement value
module ous_booth #(
    parameter integer WIDTH = 10
) (
    value,
    digits
);

  localparam integer DIGITS = WIDTH / 2;

  input wire [WIDTH-1:0] value;
  output reg [3*DIGITS-1:0] digits;

  integer digit;
  reg high;
  reg middle;
  reg low;

  always @(*) begin
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      high = value[2*digit+1];
      middle = value[2*digit];
      low = (digit == 0) ? 1'b0 : value[2*digit-1];
      digits[3*digit] = middle ^ low;
      digits[3*digit+1] = (high & ~middle & ~low) | (~high & middle & low);
      digits[3*digit+2] = high & ~(middle & low);
    end
  end

endmodule
