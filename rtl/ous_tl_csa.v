// Multi-operand adder as a carry-save tree. With RESULTS of 1 the tree ends
// in one carry-propagate add; otherwise it stops at RESULTS operands whose sum
// is the total, so that a tree can be split across pipeline stages.
module ous_tl_csa (
    operands,
    total
);
  parameter integer OPERANDS = 4;
  parameter integer WIDTH = 16;
  parameter integer RESULTS = 1;

  localparam integer KEEP = (RESULTS < 2) ? 2 : RESULTS;

  input wire [OPERANDS*WIDTH-1:0] operands;
  output wire [RESULTS*WIDTH-1:0] total;

  // Operand count of each level, without a divide
  function integer level_groups;
    input integer count;
    integer rest;
    begin
      level_groups = 0;
      rest = count;
      while (rest >= 3) begin
        rest = rest - 3;
        level_groups = level_groups + 1;
      end
    end
  endfunction

  function integer level_count;
    input integer level;
    integer step;
    integer count;
    begin
      count = OPERANDS;
      for (step = 0; step < level; step = step + 1) count = count - level_groups(count);
      level_count = count;
    end
  endfunction

  function integer level_base;
    input integer level;
    integer step;
    begin
      level_base = 0;
      for (step = 0; step < level; step = step + 1) level_base = level_base + level_count(step);
    end
  endfunction

  function integer level_total;
    input integer first;
    begin
      level_total = first;
      while (level_count(level_total) > KEEP) level_total = level_total + 1;
    end
  endfunction

  localparam integer LEVELS = level_total(0);
  localparam integer NODES = level_base(LEVELS + 1);

  wire [NODES*WIDTH-1:0] node;

  assign node[OPERANDS*WIDTH-1:0] = operands;

  // 3:2 compressors, leftovers pass straight through
  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT = level_count(level);
      localparam integer GROUPS = level_groups(COUNT);
      localparam integer BASE = level_base(level);
      localparam integer NEXT = level_base(level + 1);

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] in_a = node[(BASE+3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] in_b = node[(BASE+3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] in_c = node[(BASE+3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] carry = (in_a[WIDTH-2:0] & in_b[WIDTH-2:0]) |
            (in_a[WIDTH-2:0] & in_c[WIDTH-2:0]) | (in_b[WIDTH-2:0] & in_c[WIDTH-2:0]);

        assign node[(NEXT+2*group)*WIDTH+:WIDTH]   = in_a ^ in_b ^ in_c;
        assign node[(NEXT+2*group+1)*WIDTH+:WIDTH] = {carry, 1'b0};
      end

      for (group = 3 * GROUPS; group < COUNT; group = group + 1) begin : g_pass
        assign node[(NEXT+2*GROUPS+group-3*GROUPS)*WIDTH+:WIDTH] = node[(BASE+group)*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // Final carry-propagate add, or the remaining operands padded with zeros
  localparam integer LAST = level_base(LEVELS);
  localparam integer LEFT = level_count(LEVELS);

  generate
    if (RESULTS > 1) begin : g_partial
      assign total[LEFT*WIDTH-1:0] = node[LAST*WIDTH+:LEFT*WIDTH];
      if (LEFT < RESULTS) begin : g_pad
        assign total[RESULTS*WIDTH-1:LEFT*WIDTH] = {((RESULTS - LEFT) * WIDTH) {1'b0}};
      end
    end else if (LEFT == 2) begin : g_two
      assign total = node[LAST*WIDTH+:WIDTH] + node[(LAST+1)*WIDTH+:WIDTH];
    end else begin : g_one
      assign total = node[LAST*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
