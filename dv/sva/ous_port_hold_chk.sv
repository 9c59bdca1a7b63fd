// Port outputs held from a move of rst_n between edges to the next rising edge
module ous_port_hold_chk #(
    parameter int WIDTH = 1,
    // Field names and widths of port_outputs from the top bit down
    // ("name:width" separated by spaces), for the failure messages only
    parameter string FIELDS = ""
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] port_outputs
);

  localparam realtime SETTLE = 0.05;

  // Windows checked and failed, read by the testbenches
  int fall_windows = 0;
  int rise_windows = 0;
  int fall_failures = 0;
  int rise_failures = 0;
  int failures = 0;

  // Last failure, for the testbench to report
  string message = "";
  logic [WIDTH-1:0] reference;
  logic [WIDTH-1:0] changed_to;
  realtime moved_at = 0.0;
  realtime changed_at = 0.0;

  string path;
  initial path = $sformatf("%m");

  // Outputs as they settled after the last edge
  logic [WIDTH-1:0] settled;
  bit settled_valid = 1'b0;
  bit window = 1'b0;
  bit window_fall;
  bit window_failed;

  // The reference is taken before the fall, so a change in the time step
  // of the fall is caught too, whichever of the two the simulator runs first.
  // The check at the edge runs before the edge's own updates.
  always @(posedge clk) begin
    if (window && !window_failed && port_outputs !== reference) flag();
    window = 1'b0;
    settled_valid = 1'b0;
    #(SETTLE);
    settled = port_outputs;
    settled_valid = 1'b1;
  end

  always @(posedge rst_n or negedge rst_n) begin
    if (settled_valid && !window) begin
      window = 1'b1;
      window_fall = (rst_n !== 1'b1);
      window_failed = 1'b0;
      reference = settled;
      moved_at = $realtime;
      if (window_fall) fall_windows++;
      else rise_windows++;
    end
  end

  always @(port_outputs) if (window && !window_failed && port_outputs !== reference) flag();

  function automatic void flag();
    window_failed = 1'b1;
    changed_to = port_outputs;
    changed_at = $realtime;
    if (window_fall) fall_failures++;
    else rise_failures++;
    message = $sformatf("%s: rst_n %s at %0.2f ns and outputs changed at %0.2f ns, before the next rising edge:%s",
                        path, window_fall ? "fell" : "rose", moved_at, changed_at,
                        changed_fields(reference, changed_to));
    failures++;
  endfunction

  // Fields that differ, with both values. The comparison itself is over
  // the whole vector, so a FIELDS that does not add up only loses names.
  function automatic string changed_fields(logic [WIDTH-1:0] was, logic [WIDTH-1:0] now);
    string spec;
    string text;
    int start;
    int colon;
    int lsb;
    spec = {FIELDS, " "};
    text = "";
    start = 0;
    colon = -1;
    lsb = WIDTH;
    for (int i = 0; i < spec.len(); i++) begin
      if (spec[i] == ":") colon = i;
      else if (spec[i] == " ") begin
        if (colon > start) begin
          logic [WIDTH-1:0] mask;
          int width;
          width = spec.substr(colon + 1, i - 1).atoi();
          lsb -= width;
          mask = ((WIDTH'(1) << width) - WIDTH'(1)) << lsb;
          if ((was & mask) !== (now & mask))
            text = {text, $sformatf(" %s %0h to %0h", spec.substr(start, colon - 1),
                                    (was & mask) >> lsb, (now & mask) >> lsb)};
        end
        start = i + 1;
        colon = -1;
      end
    end
    if (lsb != 0) text = {text, $sformatf(" outputs %0h to %0h", was, now)};
    return text;
  endfunction

endmodule

// ous_1r and ous_2r. The detector's bind is in ous_det_top_chk.sv. Its
// testbench reads this file for the module alone, and both simulators skip
// the bind to ous_1r, which is not in that design.
`ifdef OUS_TB_2R
`define OUS_HOLD_TOP ous_2r
`else
`define OUS_HOLD_TOP ous_1r
`endif

bind `OUS_HOLD_TOP ous_port_hold_chk #(
    .WIDTH (122),
    .FIELDS("axis_tvalid:1 axis_tdata:64 axis_tuser:9 axis_tkeep:8 axis_tlast:1 axis_tdest:4 apb_pready:1 apb_prdata:32 apb_pslverr:1 irq:1")
) u_port_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_outputs({axis_tvalid, axis_tdata, axis_tuser, axis_tkeep, axis_tlast, axis_tdest,
                   apb_pready, apb_prdata, apb_pslverr, irq})
);

`undef OUS_HOLD_TOP
