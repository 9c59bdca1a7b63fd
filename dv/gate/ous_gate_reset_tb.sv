// Control outputs of a netlist from an unknown state through reset

module ous_gate_reset_tb;
  `include "ous_regs.vh"

  localparam int UNKNOWN_CYCLES = 4;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 200;
  // The staging copy that starts after reset holds the first read for its
  // 33 cycles
  localparam int APB_WAIT_LIMIT = 40;

  logic        clk = 1'b0;
  logic        rst_n;
  logic [47:0] adc_data;
  logic        rd_gate;
  logic [ 3:0] zone_sel;
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;
  logic [ 2:0] apb_pprot;
  wire         apb_pready;
  wire  [31:0] apb_prdata;
  wire         apb_pslverr;
  wire         axis_tvalid;
  logic        axis_tready;
  wire  [63:0] axis_tdata;
  wire  [ 8:0] axis_tuser;
  wire  [ 7:0] axis_tkeep;
  wire         axis_tlast;
  wire  [ 3:0] axis_tdest;
  wire         irq;

  always #1.5 clk = ~clk;

`ifdef OUS_GATE_2R
  ous_2r dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc0_data  (adc_data),
      .adc1_data  (~adc_data),
      .rd_gate    (rd_gate),
      .zone_sel   (zone_sel),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata (axis_tdata),
      .axis_tuser (axis_tuser),
      .axis_tkeep (axis_tkeep),
      .axis_tlast (axis_tlast),
      .axis_tdest (axis_tdest),
      .irq        (irq)
  );
`else
  ous_1r dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_data   (adc_data),
      .rd_gate    (rd_gate),
      .zone_sel   (zone_sel),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata (axis_tdata),
      .axis_tuser (axis_tuser),
      .axis_tkeep (axis_tkeep),
      .axis_tlast (axis_tlast),
      .axis_tdest (axis_tdest),
      .irq        (irq)
  );
`endif

  int unsigned seed = 1;
  int waited;
  int errors = 0;
  int samples = 0;
  bit watching = 1'b0;
  bit in_reset = 1'b0;
  bit after_reset = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR [reset] %0.1f ns: %s", $realtime, what);
  endtask

  // Control outputs at every falling edge, once the logic has entered reset
  always @(negedge clk) begin
    if (watching) begin
      samples++;
      if ($isunknown(
              {axis_tvalid, axis_tlast, axis_tkeep, axis_tdest, apb_pready, apb_pslverr, irq}
          ))
        fail($sformatf(
             "unknown control output: TVALID %b TLAST %b TKEEP %b TDEST %b PREADY %b PSLVERR %b irq %b",
             axis_tvalid,
             axis_tlast,
             axis_tkeep,
             axis_tdest,
             apb_pready,
             apb_pslverr,
             irq
             ));
      if (in_reset && {axis_tvalid, axis_tlast, apb_pready, irq} !== 4'b0000)
        fail($sformatf(
             "in reset: TVALID %b TLAST %b PREADY %b irq %b",
             axis_tvalid,
             axis_tlast,
             apb_pready,
             irq
             ));
      if (after_reset && apb_pready !== 1'b0)
        fail($sformatf("PREADY %b in the first cycle after reset", apb_pready));
    end
  end

  // Free-running ADC samples, known from the start
  always @(posedge clk) adc_data <= {$urandom, $urandom};

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    rst_n = 1'bx;
    adc_data = '0;
    rd_gate = 1'b0;
    zone_sel = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    axis_tready = 1'b1;

    // Unknown reset, then a fall between clock edges. The logic enters reset
    // at the second rising edge after it.
    repeat (UNKNOWN_CYCLES) @(posedge clk);
    #0.7 rst_n = 1'b0;
    @(posedge clk);
    @(posedge clk);
    in_reset = 1'b1;
    watching = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);

    // Release between edges; the logic leaves reset at the second rising
    // edge after it. PREADY is still low in the next cycle, in which the ID
    // read is set up.
    #0.2;
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    #0.2;
    in_reset = 1'b0;
    after_reset = 1'b1;
    apb_psel = 1'b1;
    apb_paddr = OUS_REG_ID;
    @(posedge clk);
    #0.2;
    after_reset = 1'b0;
    apb_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb_pready !== 1'b1 && waited < APB_WAIT_LIMIT);
    if (apb_pready !== 1'b1) fail($sformatf("ID read not ready after %0d cycles", waited));
    else if (apb_prdata !== OUS_ID_VALUE || apb_pslverr !== 1'b0)
      fail($sformatf("ID read %h, PSLVERR %b, expected %h", apb_prdata, apb_pslverr, OUS_ID_VALUE));
    #0.2;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    repeat (RUN_CYCLES) @(posedge clk);

    $display("STATS reset_known: %0d samples of the control outputs", samples);
    if (errors == 0 && samples > RESET_CYCLES) begin
      $display("PASS reset_known seed %0d", seed);
      $finish;
    end else begin
      $display("FAIL reset_known seed %0d: %0d errors", seed, errors);
      $fatal(1, "reset_known failed");
    end
  end
endmodule
