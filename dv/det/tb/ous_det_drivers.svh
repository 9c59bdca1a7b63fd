// Port drivers

// Every driver changes its signals just after the falling edge, so the
// design samples them half a cycle later without a race.
class ous_det_source;
  virtual ous_det_in_if vif;
  ous_det_stream_item queue[$];
  ous_det_beat offered;
  int gap_left;
  longint beats_sent;
  longint stall_cycles;
  int stall_run;
  int stall_notes;
  bit count_stalls;

  function new(virtual ous_det_in_if vif);
    this.vif = vif;
    gap_left = 0;
    beats_sent = 0;
    stall_cycles = 0;
    stall_run = 0;
    stall_notes = 0;
    count_stalls = 1'b0;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
    vif.tuser  = '0;
    vif.tkeep  = '0;
    vif.tlast  = 1'b0;
    vif.tdest  = '0;
  endfunction

  function void push_sector(ous_det_sector_item sector);
    foreach (sector.items[i]) queue.push_back(sector.items[i]);
  endfunction

  function void push_gap(int cycles);
    ous_det_stream_item item;
    item = new();
    item.gap = 1'b1;
    item.cycles = cycles;
    queue.push_back(item);
  endfunction

  function void push_beat(ous_det_beat beat);
    ous_det_stream_item item;
    item = new();
    item.beat = beat;
    queue.push_back(item);
  endfunction

  function bit busy();
    return offered != null || queue.size() > 0 || gap_left > 0;
  endfunction

  task run();
    forever begin
      @(vif.mon_cb);
      if (offered != null && vif.mon_cb.tvalid === 1'b1 && vif.mon_cb.tready === 1'b1) begin
        if (stall_run > 0 && count_stalls && stall_notes < 20) begin
          ous_det_report::note("source", $sformatf(
                               "input stalled %0d cycles before beat %0d", stall_run, beats_sent));
          stall_notes++;
        end
        stall_run = 0;
        offered   = null;
        beats_sent++;
      end else if (offered != null && count_stalls) begin
        stall_cycles++;
        stall_run++;
      end
      @(negedge vif.clk);
      if (offered != null) continue;
      while (gap_left == 0 && queue.size() > 0 && queue[0].gap) gap_left = queue.pop_front().cycles;
      if (gap_left > 0) begin
        gap_left--;
        drive_idle();
      end else if (queue.size() > 0) begin
        offered = queue.pop_front().beat;
        vif.tvalid = 1'b1;
        vif.tdata = offered.data;
        vif.tuser = offered.user;
        vif.tkeep = offered.keep;
        vif.tlast = offered.last;
        vif.tdest = offered.dest;
      end else drive_idle();
    end
  endtask
endclass

// Output ready: random at ready_pct, with long stalls now and then
class ous_det_sink;
  virtual ous_axis_if vif;
  int ready_pct;
  int stall_per_mille;
  int stall_min;
  int stall_max;
  int stall_left;
  process owner;

  function new(virtual ous_axis_if vif);
    this.vif = vif;
    ready_pct = 100;
    stall_per_mille = 0;
    stall_min = 0;
    stall_max = 0;
    stall_left = 0;
    vif.tready = 1'b0;
  endfunction

  function void set_random(int ready_pct, int stall_per_mille = 0, int stall_min = 0,
                           int stall_max = 0);
    this.ready_pct = ready_pct;
    this.stall_per_mille = stall_per_mille;
    this.stall_min = stall_min;
    this.stall_max = stall_max;
  endfunction

  function void stall(int cycles);
    stall_left = cycles;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (stall_left == 0 && stall_per_mille > 0 && $urandom_range(999) < stall_per_mille)
        stall_left = $urandom_range(stall_max, stall_min);
      if (stall_left > 0) begin
        vif.tready = 1'b0;
        stall_left--;
      end else vif.tready = ($urandom_range(99) < ready_pct);
    end
  endtask
endclass

class ous_det_apb_master;
  virtual ous_apb_if vif;
  int timeout;
  bit busy;

  function new(virtual ous_apb_if vif);
    this.vif = vif;
    timeout = 400;
    busy = 1'b0;
    idle();
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer; its setup phase starts at the next falling edge. The
  // scoreboard checks the answer against the model.
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr);
    int waited;
    if (busy) ous_det_report::error("apb", "overlapping accesses from two processes");
    busy = 1'b1;
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom());
    vif.pstrb = strb;
    vif.pprot = 3'($urandom_range(7));
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      @(vif.mon_cb);
      if (vif.mon_cb.pready === 1'b1) break;
      waited++;
      if (waited > timeout) begin
        ous_det_report::error("apb", $sformatf("no PREADY after %0d cycles at 0x%03h", waited, addr
                              ));
        break;
      end
    end
    rdata  = vif.mon_cb.prdata;
    slverr = vif.mon_cb.pslverr;
    @(negedge vif.clk);
    idle();
    busy = 1'b0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] r;
    bit e;
    access (1'b1, addr, data, strb, r, e);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit e;
    access (1'b0, addr, 32'h0, 4'h0, data, e);
  endtask
endclass
