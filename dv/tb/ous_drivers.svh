// Port drivers

// Every driver changes its signals just after the falling edge, so the
// design samples them half a cycle later without a race.
class ous_adc_driver;
  virtual ous_adc_if vif;
  ous_channel channel;
  bit use_channel;
  bit [47:0] queue[$];
  longint beats;
  int idle_amplitude;

  // The second reader copies the first unless its own queue has a beat or
  // the channel builds two readers
  bit [47:0] queue_second[$];
  bit [47:0] second;

  // Beats that replace one reader's beat whatever its source, so that a
  // test can hit one reader of a channel sector alone
  bit [47:0] overlay_first[$];
  bit [47:0] overlay_second[$];

  function new(virtual ous_adc_if vif, ous_channel channel);
    this.vif = vif;
    this.channel = channel;
    use_channel = 1'b0;
    beats = 0;
    idle_amplitude = 0;
    second = '0;
  endfunction

  function bit [47:0] idle_beat();
    bit [47:0] b;
    for (int i = 0; i < OUS_LANES; i++)
    b[6*i+:6] = (idle_amplitude == 0) ? 6'd0 :
        6'($urandom_range(2 * idle_amplitude) - idle_amplitude);
    return b;
  endfunction

  function bit [47:0] next();
    bit [47:0] b;
    bit from_channel;
    from_channel = 1'b0;
    vif.chan_sample = -1;
    if (queue.size() > 0) b = queue.pop_front();
    else if (use_channel) begin
      vif.chan_sample = channel.sample_count();
      b = channel.next_beat();
      from_channel = 1'b1;
    end else b = idle_beat();
    if (queue_second.size() > 0) second = queue_second.pop_front();
    else if (from_channel && channel.readers > 1) second = channel.second_beat();
    else second = b;
    if (overlay_first.size() > 0) b = overlay_first.pop_front();
    if (overlay_second.size() > 0) second = overlay_second.pop_front();
    beats++;
    return b;
  endfunction

  task run();
    vif.adc_data  = '0;
    vif.adc1_data = '0;
    forever begin
      @(negedge vif.clk);
      vif.adc_data  = next();
      vif.adc1_data = second;
    end
  endtask
endclass

class ous_gate_driver;
  virtual ous_gate_if vif;

  function new(virtual ous_gate_if vif);
    this.vif = vif;
    vif.rd_gate = 1'b0;
    vif.zone_sel = '0;
  endfunction

  task set(bit gate, bit [3:0] zone);
    @(negedge vif.clk);
    vif.rd_gate  = gate;
    vif.zone_sel = zone;
  endtask

  task set_gate(bit gate);
    @(negedge vif.clk);
    vif.rd_gate = gate;
  endtask

  task set_zone(bit [3:0] zone);
    @(negedge vif.clk);
    vif.zone_sel = zone;
  endtask

  // Gate high for length cycles, then low
  task pulse(int length);
    @(negedge vif.clk);
    vif.rd_gate = 1'b1;
    repeat (length) @(negedge vif.clk);
    vif.rd_gate = 1'b0;
  endtask
endclass

class ous_apb_master;
  virtual ous_apb_if vif;
  int timeout;
  bit busy;

  function new(virtual ous_apb_if vif);
    this.vif = vif;
    timeout = 200;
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

  // One transfer; the monitor checks the answer against the model. With
  // chain set the bus is left in its access phase, and the caller must start
  // the next transfer at once so that its setup follows without an idle cycle.
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr, input bit chain = 1'b0);
    int waited;
    if (busy) ous_report::error("apb_master", "overlapping accesses from two processes");
    busy = 1'b1;
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom());
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'($urandom_range(7));
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      @(vif.mon_cb);
      if (vif.mon_cb.pready === 1'b1) break;
      waited++;
      if (waited > timeout) begin
        ous_report::error("apb_master", $sformatf(
                          "no PREADY after %0d cycles at 0x%03h", waited, addr));
        break;
      end
    end
    rdata  = vif.mon_cb.prdata;
    slverr = vif.mon_cb.pslverr;
    busy   = 1'b0;
    if (chain) return;
    @(negedge vif.clk);
    idle();
  endtask

  // Reads back to back, with no idle cycle between them
  task burst(bit [11:0] addrs[$]);
    bit [31:0] r;
    bit e;
    foreach (addrs[i]) access (1'b0, addrs[i], 32'h0, 4'h0, r, e, i < addrs.size() - 1);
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

class ous_axis_sink;
  virtual ous_axis_if vif;
  int ready_pct;
  int stall_pct;
  int stall_min;
  int stall_max;
  int stall_left;
  bit hold_low;

  function new(virtual ous_axis_if vif);
    this.vif   = vif;
    ready_pct  = 100;
    stall_pct  = 0;
    stall_min  = 0;
    stall_max  = 0;
    stall_left = 0;
    hold_low   = 1'b0;
    vif.tready = 1'b0;
  endfunction

  // Ready with probability ready_pct, and now and then a long stall
  function void set_random(int ready_pct, int stall_pct = 0, int stall_min = 0, int stall_max = 0);
    this.ready_pct = ready_pct;
    this.stall_pct = stall_pct;
    this.stall_min = stall_min;
    this.stall_max = stall_max;
  endfunction

  function void stall(int cycles);
    stall_left = cycles;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (stall_left == 0 && stall_pct > 0 && $urandom_range(999) < stall_pct)
        stall_left = $urandom_range(stall_max, stall_min);
      if (hold_low) vif.tready = 1'b0;
      else if (stall_left > 0) begin
        vif.tready = 1'b0;
        stall_left--;
      end else vif.tready = ($urandom_range(99) < ready_pct);
    end
  endtask
endclass
