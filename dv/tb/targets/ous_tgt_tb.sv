// Target bench: seeded channel sectors through ous_1r, or ous_2r with
// OUS_TB_2R defined, dumped for the model

module ous_tgt_tb;

  `include "ous_regs.vh"
  `include "ous_channel.svh"
  `include "ous_tgt_sector.svh"

  localparam real CLOCK_NS = 3.0;
  localparam longint HISTORY_BEATS = 4;
  localparam longint TAIL_BEATS = 12;
  localparam int IDLE_BEATS = 24;
  localparam int DRAIN_LIMIT = 4000;
  localparam int COPY_LIMIT = 2000;
  localparam int SYNC_TOLERANCE = 6;
  localparam int SYNC_OPEN = 16;
  localparam int SYNC_LENGTH = 96;

  logic clk;
  logic rst_n;
  logic [47:0] adc_data;
  logic [47:0] adc1_data;
  logic rd_gate;
  logic [3:0] zone_sel;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic axis_tvalid;
  logic axis_tready;
  logic [63:0] axis_tdata;
  logic [8:0] axis_tuser;
  logic [7:0] axis_tkeep;
  logic axis_tlast;
  logic [3:0] axis_tdest;
  logic irq;

`ifdef OUS_TB_2R
  ous_2r dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc0_data(adc_data),
      .adc1_data(adc1_data),
`else
  ous_1r dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
`endif
      .rd_gate(rd_gate),
      .zone_sel(zone_sel),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata(axis_tdata),
      .axis_tuser(axis_tuser),
      .axis_tkeep(axis_tkeep),
      .axis_tlast(axis_tlast),
      .axis_tdest(axis_tdest),
      .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_NS / 2.0) clk = ~clk;
  end

  // Free-running ADC, channel beat b is on adc_data in cycle b
  ous_channel channel;
  longint adc_count;
  longint gate_start;
  longint gate_stop;
  longint record_start;
  logic [47:0] adc_now;
  logic [47:0] adc1_now;
  logic [47:0] beat_log[longint];
  logic [47:0] beat1_log[longint];

  always @(posedge clk) begin
    adc_now = channel.next_beat();
    adc1_now = channel.second_beat();
    adc_data <= adc_now;
    adc1_data <= adc1_now;
    rd_gate  <= (adc_count >= gate_start) && (adc_count < gate_stop);
    if (adc_count >= record_start && adc_count <= gate_stop) begin
      beat_log[adc_count]  = adc_now;
      beat1_log[adc_count] = adc1_now;
    end
    adc_count = adc_count + 1;
  end

  // Stream sink, always ready
  typedef struct {
    logic [63:0] data;
    logic [8:0] user;
    logic [7:0] keep;
    logic last;
    logic [3:0] dest;
  } stream_beat_t;
  stream_beat_t stream_log[$];
  int tlast_count;
  int tlast_expected;

  always @(posedge clk) begin
    if (rst_n && axis_tvalid && axis_tready) begin
      stream_log.push_back('{axis_tdata, axis_tuser, axis_tkeep, axis_tlast, axis_tdest});
      if (axis_tlast) tlast_count <= tlast_count + 1;
    end
  end

  // APB master, one access at a time
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    apb_pstrb <= 4'hF;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (!apb_pready) @(posedge clk);
    rdata = apb_prdata;
    if (apb_pslverr) $fatal(1, "PSLVERR at address %03h", addr);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    apb_access(1'b1, addr, wdata, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    apb_access(1'b0, addr, 32'h0, rdata);
  endtask

  task automatic wait_beats(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Zone 0 is rewritten and committed for every sector
  task automatic load_zone(input ous_tgt_sector s);
    logic [31:0] status;
    int waited;
    for (int w = 0; w < 32; w++) apb_write(OUS_ZONE_BASE + 12'(4 * w), s.zone[w]);
    apb_write(OUS_REG_STATUS, 32'hFFFF_FFFF);
    apb_write(OUS_REG_ZONE_COMMIT, 32'h0);
    waited = 0;
    do begin
      apb_read(OUS_REG_STATUS, status);
      waited++;
      if (waited > COPY_LIMIT) $fatal(1, "no COPY_DONE for sector %0d", s.id);
    end while (!status[OUS_ST_COPY_DONE]);
    apb_write(OUS_REG_STATUS, 32'hFFFF_FFFF);
  endtask

  // Sync mark window around the mark's last baud
  task automatic load_globals(input ous_tgt_sector s);
    int first;
    first = s.preamble_bits + SYNC_OPEN;
    apb_write(OUS_REG_SYNC_PATTERN, s.sync_pattern);
    apb_write(OUS_REG_SYNC_CTRL, 32'h1 | (32'(SYNC_TOLERANCE) << OUS_SYNC_TOL_LSB));
    apb_write(OUS_REG_SYNC_WINDOW, 32'(first) | (32'(SYNC_LENGTH) << 16));
    apb_write(OUS_REG_TA_CTRL, 32'h0);
    apb_write(OUS_REG_DROPOUT_CTRL, 32'h0);
  endtask

  initial begin
    string list_file;
    string out_dir;
    int list_fd;
    int fd;
    int sectors;
    int drained;
    longint gate_beat;
    longint gate_end;
    logic [31:0] value;
    ous_tgt_sector s;

    if (!$value$plusargs("sectors=%s", list_file)) $fatal(1, "missing +sectors=FILE");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out=DIR");
    list_fd = $fopen(list_file, "r");
    if (list_fd == 0) $fatal(1, "cannot open %s", list_file);

    channel = new(1);
    adc_count = 0;
    gate_start = -1;
    gate_stop = -1;
    record_start = 0;
    tlast_count = 0;
    tlast_expected = 0;
    rst_n = 1'b0;
    rd_gate = 1'b0;
    zone_sel = 4'h0;
    adc_data = '0;
    adc1_data = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    axis_tready = 1'b1;
    wait_beats(8);
    rst_n <= 1'b1;
    wait_beats(8);

    sectors = 0;
    forever begin
      s = ous_tgt_sector::read(list_fd);
      if (s == null) break;

      // A reset ahead of every sector makes it replay alone, whatever ran before
      rst_n <= 1'b0;
      wait_beats(4);
      rst_n <= 1'b1;
      wait_beats(8);
      load_globals(s);
      load_zone(s);

      // Bit 0 begins lead samples from the gate plus a random fraction. The
      // lead is negative, so the equalized preamble is there from baud 0, and
      // the NCO, which restarts at phase 0 after the reset, meets it at a
      // random phase.
      beat_log.delete();
      beat1_log.delete();
      stream_log.delete();
      ous_instant_pkg::log.delete();

      // The sector is drawn right after its reseed, and its first history
      // beat is the next one out, as in the channel dump. The draws then
      // match that bench whatever the register loads cost, and the studies
      // on channel dumps see the same sectors as this bench.
      @(negedge clk);
      s.apply(channel);
      gate_beat = adc_count + HISTORY_BEATS;
      channel.start_sector(gate_beat * 8 + longint'(s.lead));
      gate_end = longint'($rtoi(channel.get_instant(channel.num_bits() - 1))) / 8 + TAIL_BEATS;
      record_start = gate_beat - HISTORY_BEATS;
      gate_stop = gate_end;
      gate_start = gate_beat;
      while (adc_count <= gate_end + 1) @(posedge clk);

      // The sector closes with its TLAST beat
      drained = 0;
      while (tlast_count < tlast_expected + 1) begin
        @(posedge clk);
        drained++;
        if (drained > DRAIN_LIMIT) $fatal(1, "no TLAST for sector %0d", s.id);
      end
      tlast_expected++;
      wait_beats(IDLE_BEATS);

      fd = $fopen($sformatf("%s/sector_%0d.txt", out_dir, s.id), "w");
      if (fd == 0) $fatal(1, "cannot write into %s", out_dir);
      s.dump_channel(fd, channel, gate_beat);
      foreach (beat_log[b]) begin
        $fdisplay(fd, "adc %0d %012h", b - gate_beat, beat_log[b]);
        if (s.readers > 1) $fdisplay(fd, "adc1 %0d %012h", b - gate_beat, beat1_log[b]);
      end
      $fdisplay(fd, "param zone_sel %0d", zone_sel);
      foreach (stream_log[i])
      $fdisplay(
          fd,
          "out %016h %03h %02h %0d %h",
          stream_log[i].data,
          stream_log[i].user,
          stream_log[i].keep,
          stream_log[i].last,
          stream_log[i].dest
      );
      foreach (ous_instant_pkg::log[i])
      $fdisplay(
          fd,
          "inst %0d %0d %0d %0d %0d %0d %0d %06h",
          ous_instant_pkg::log[i].baud,
          ous_instant_pkg::log[i].sample,
          ous_instant_pkg::log[i].lane,
          ous_instant_pkg::log[i].mu,
          ous_instant_pkg::log[i].epoch,
          ous_instant_pkg::log[i].track,
          ous_instant_pkg::log[i].hold,
          ous_instant_pkg::log[i].step
      );
      apb_read(OUS_REG_SYNC_INDEX, value);
      $fdisplay(fd, "reg SYNC_INDEX %08h", value);
      apb_read(OUS_REG_SYNC_TIME, value);
      $fdisplay(fd, "reg SYNC_TIME %08h", value);
      apb_read(OUS_REG_SECTOR_INFO, value);
      $fdisplay(fd, "reg SECTOR_INFO %08h", value);
      apb_read(OUS_REG_STATUS, value);
      $fdisplay(fd, "reg STATUS %08h", value);
      apb_read(OUS_REG_ACQ_STEP, value);
      $fdisplay(fd, "reg ACQ_STEP %08h", value);
      apb_read(OUS_REG_ACQ_PHASE, value);
      $fdisplay(fd, "reg ACQ_PHASE %08h", value);
      apb_read(OUS_REG_ACQ_MAG, value);
      $fdisplay(fd, "reg ACQ_MAG %08h", value);
      $fdisplay(fd, "done");
      $fclose(fd);
      apb_write(OUS_REG_STATUS, 32'hFFFF_FFFF);
      sectors++;
    end
    $display("target bench: %0d sectors", sectors);
    $finish;
  end

endmodule
