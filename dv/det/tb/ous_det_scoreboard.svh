// Monitors and scoreboard: every beat, every register read and irq against the model

// Cycles of one sector's beats at the ports
class ous_det_timing_record;
  ous_det_sector sector;
  int index;
  longint accepted[$];
  longint valid[$];
  longint idle_cycles;
  bit copied;
endclass

class ous_det_scoreboard;
  virtual ous_sys_if sys_vif;
  virtual ous_det_in_if in_vif;
  virtual ous_axis_if out_vif;
  virtual ous_apb_if apb_vif;
  virtual ous_det_probe_if probe_vif;

  ous_det_ctl_model ctl;
  longint cycle;

  // Reset: rst_n low as sampled at the last four edges, newest in bit 0
  bit [3:0] rst_low;
  bit reset_seen;
  int resets;
  bit first_pending;
  int first_sectors;
  int cut_sectors_checked;

  // Sectors in input order, from the first accepted beat until the output
  // TLAST beat; each stage keeps its own index into the list
  ous_det_sector sectors[$];
  ous_det_sector open_sector;
  int next_take;
  int next_done;
  ous_det_beat out_beats[$];
  longint out_tlast_valid;
  bit irq_history[2];

  // Sector bookkeeping beyond the model's fields
  longint tlast_in_cycle[ous_det_sector];
  bit checkable[ous_det_sector];
  bit written[ous_det_sector];
  bit [31:0] done_info[ous_det_sector];
  bit [OUS_DET_SAT_CNT_W-1:0] done_sat[ous_det_sector];

  // APB access in progress, and an output beat offered and not taken
  longint apb_setup;
  bit apb_open;
  bit apb_late;
  longint reset_end;
  ous_det_beat out_offered;

  // Counts
  longint beats_in;
  longint beats_out;
  longint sectors_out;
  longint apb_transfers;
  longint apb_reads_checked;
  longint frame_beats;
  longint frame_pulses;
  longint saturated_sectors;
  longint bad_sectors;
  int latency_max;
  int latency_min;
  int latency_last;
  longint latency_count;
  int latency_limit;
  bit latency_check;

  // Cover points of the test plan, by name
  int covered[string];
  int out_stall_run;
  longint first_accept[ous_det_sector];

  // Output sectors as text, for tests that compare two of them
  bit keep_delivered;
  string delivered[$];

  // Port cycles of the sectors that start while keep_timing is set
  bit keep_timing;
  ous_det_timing_record timings[$];
  ous_det_timing_record timing_of[ous_det_sector];
  longint out_valid_cycles[$];
  longint out_beat_first;
  longint idle_since;

  // Replay dump
  int dump_fd;
  string done_lines[$];

  function new(virtual ous_sys_if sys_vif, virtual ous_det_in_if in_vif,
               virtual ous_axis_if out_vif, virtual ous_apb_if apb_vif,
               virtual ous_det_probe_if probe_vif);
    this.sys_vif = sys_vif;
    this.in_vif = in_vif;
    this.out_vif = out_vif;
    this.apb_vif = apb_vif;
    this.probe_vif = probe_vif;
    ctl = new();
    cycle = 0;
    rst_low = '0;
    reset_seen = 1'b0;
    resets = 0;
    first_sectors = 0;
    cut_sectors_checked = 0;
    beats_in = 0;
    beats_out = 0;
    sectors_out = 0;
    apb_transfers = 0;
    apb_reads_checked = 0;
    saturated_sectors = 0;
    bad_sectors = 0;
    latency_max = 0;
    latency_min = 1 << 30;
    latency_count = 0;
    latency_limit = 200;
    latency_check = 1'b0;
    keep_delivered = 1'b0;
    keep_timing = 1'b0;
    dump_fd = 0;
    drop_all();
  endfunction

  function void drop_all();
    sectors.delete();
    open_sector = null;
    next_take   = 0;
    next_done   = 0;
    out_beats.delete();
    out_tlast_valid = -1;
    first_pending = 1'b1;
    apb_open = 1'b0;
    out_offered = null;
    frame_beats = 0;
    frame_pulses = 0;
    irq_history[0] = 1'b0;
    irq_history[1] = 1'b0;
    tlast_in_cycle.delete();
    first_accept.delete();
    out_stall_run = 0;
    checkable.delete();
    written.delete();
    done_info.delete();
    done_sat.delete();
    done_lines.delete();
    timing_of.delete();
    out_valid_cycles.delete();
    out_beat_first = -1;
    idle_since = -1;
  endfunction

  function bit idle();
    return sectors.size() == 0 && open_sector == null && out_beats.size() == 0;
  endfunction

  task run();
    forever begin
      @(sys_vif.mon_cb);
      cycle++;
      ous_det_report::cycle = cycle;
      step();
    end
  endtask

  function void step();
    bit write_pending;
    bit [11:0] write_addr;
    bit [31:0] write_data;
    bit [3:0] write_strb;
    longint in_before;
    longint out_before;
    longint apb_before;

    // The logic enters reset at the edge after one that samples rst_n low,
    // so a cycle is in reset when rst_n was low two edges before its end,
    // and the ports stay quiet one cycle longer. The state before the first
    // reset is arbitrary.
    rst_low = {rst_low[2:0], sys_vif.mon_cb.rst_n !== 1'b1};
    if (!reset_seen && !rst_low[2]) return;
    reset_seen = 1'b1;
    if (rst_low[2]) begin
      drop_all();
      ctl.reset();
      quiet_cycle("in reset", 1'b0);
      return;
    end
    if (rst_low[3]) begin
      quiet_cycle("in the first cycle after reset", 1'b1);
      return;
    end
    in_before  = beats_in;
    out_before = beats_out;
    apb_before = apb_transfers;

    // APB: reads see the registers at the end of the cycle before
    write_pending = 1'b0;
    monitor_apb(write_pending, write_addr, write_data, write_strb);

    // First beat issues, before the writes of its cycle
    if (probe_vif.mon_cb.sec_take === 1'b1) take();

    if (write_pending) ctl.write(cycle, write_addr, write_data, write_strb);
    if (probe_vif.mon_cb.sec_take === 1'b1) finish_take();

    monitor_input();

    if (probe_vif.mon_cb.frame_err === 1'b1) begin
      frame_pulses++;
      ctl.schedule_status(cycle, 1 << OUS_DET_ST_FRAME_ERR);
    end
    if (probe_vif.mon_cb.sec_done === 1'b1) sector_done();

    monitor_output();
    if (!idle()) idle_since = -1;
    else if (idle_since < 0) idle_since = cycle;

    // irq follows the registers one cycle after a read would
    if (sys_vif.mon_cb.irq !== irq_history[1])
      ous_det_report::error(
          "irq", $sformatf(
          "irq %b, expected %b from STATUS and IRQ_EN", sys_vif.mon_cb.irq, irq_history[1]));
    ctl.end_cycle(cycle);
    irq_history[1] = irq_history[0];
    irq_history[0] = ctl.irq_level();

    // The edge that ends this cycle puts the logic in reset. Its transfers
    // have completed above, and are lost with the rest.
    if (rst_low[1]) begin
      resets++;
      if (!idle()) hit("reset with sectors in flight");
      if (beats_in != in_before) hit("input beat taken at the edge entering reset");
      if (beats_out != out_before) hit("output beat taken at the edge entering reset");
      if (apb_transfers != apb_before) hit("APB transfer at the edge entering reset");
      check_cut_sector();
      ous_det_report::note("sb", "reset: sectors in flight dropped");
      drop_all();
      ctl.reset();
    end
  endfunction

  // In reset and in the cycle after it: no transfer, and an APB access
  // started here is timed from here
  function void quiet_cycle(string when, bit first_after);
    check_quiet(when);
    if (apb_vif.mon_cb.psel === 1'b1 && !apb_open) begin
      apb_open  = 1'b1;
      apb_setup = cycle;
      apb_late  = 1'b0;
      if (first_after) hit("APB access in the first cycle after reset");
    end
    if (in_vif.mon_cb.tvalid === 1'b1 && first_after)
      hit("stream beat offered in the first cycle after reset");
    reset_end = cycle;
    ctl.end_cycle(cycle);
    irq_history[1] = irq_history[0];
    irq_history[0] = ctl.irq_level();
  endfunction

  // Beats of the output sector that a reset cuts, against the model where
  // its input sector was complete
  function void check_cut_sector();
    ous_det_sector sector;
    if (out_beats.size() == 0 || sectors.size() == 0) return;
    sector = sectors[0];
    if (!tlast_in_cycle.exists(sector) || !checkable.exists(sector)) return;
    void'(ready_to_compare(sector));
    cut_sectors_checked++;
    hit("cut output sector checked");
    if (out_beats.size() >= sector.beats_out.size()) begin
      ous_det_report::error("sb", $sformatf(
                            "cut sector: %0d beats out without TLAST, the sector has %0d",
                            out_beats.size(),
                            sector.beats_out.size()
                            ));
      return;
    end
    foreach (out_beats[m]) begin
      ous_det_beat want;
      bit same;
      want = sector.beats_out[m];
      if (checkable[sector]) same = out_beats[m].same(want);
      else
        same = out_beats[m].keep == want.keep && out_beats[m].last == want.last &&
            out_beats[m].user[OUS_DET_BAD_BIT] == want.user[OUS_DET_BAD_BIT];
      if (!same) begin
        ous_det_report::error("sb", $sformatf("cut sector beat %0d: got %s, expected %s", m,
                                              out_beats[m].image(), want.image()));
        break;
      end
    end
  endfunction

  function void check_quiet(string when);
    string bad;
    bad = "";
    if (in_vif.mon_cb.tready !== 1'b0) bad = {bad, " s_axis_tready"};
    if (out_vif.mon_cb.tvalid !== 1'b0) bad = {bad, " m_axis_tvalid"};
    if (out_vif.mon_cb.tlast !== 1'b0) bad = {bad, " m_axis_tlast"};
    if (apb_vif.mon_cb.pready !== 1'b0) bad = {bad, " apb_pready"};
    if (sys_vif.mon_cb.irq !== 1'b0) bad = {bad, " irq"};
    if (bad != "") ous_det_report::error("reset", {"high ", when, ":", bad});
  endfunction

  function void monitor_apb(output bit write_pending, output bit [11:0] write_addr,
                            output bit [31:0] write_data, output bit [3:0] write_strb);
    bit [11:0] addr;
    int nominal;
    int table_profile;
    int table_word;
    longint due;
    write_pending = 1'b0;
    if (apb_vif.mon_cb.psel !== 1'b1) begin
      apb_open = 1'b0;
      return;
    end
    if (!apb_open) begin
      apb_open  = 1'b1;
      apb_setup = cycle;
      apb_late  = 1'b0;
      if (apb_vif.mon_cb.penable === 1'b1)
        ous_det_report::error("apb", "PENABLE high in the setup cycle");
    end
    if (apb_vif.mon_cb.penable !== 1'b1) begin
      if (apb_vif.mon_cb.pready === 1'b1 && cycle > apb_setup)
        ous_det_report::error("apb", "PREADY in a setup cycle");
      return;
    end
    addr = apb_vif.mon_cb.paddr;
    nominal = (!apb_vif.mon_cb.pwrite && ctl.table_address(addr, table_profile, table_word)) ? 2 :
        1;

    // An access that no reset delayed completes when due, also in the two
    // cycles before the logic enters reset
    if (apb_vif.mon_cb.pready !== 1'b1) begin
      due = ctl.apb_due(apb_setup + nominal);
      if (!apb_late && cycle >= due &&
          !(reset_end >= apb_setup - 1 && cycle < reset_end + 1 + nominal)) begin
        apb_late = 1'b1;
        ous_det_report::error("apb", $sformatf(
                              "transfer at 0x%03h not complete after %0d access cycles, due in %0d",
                              addr,
                              cycle - apb_setup,
                              due - apb_setup
                              ));
      end
      return;
    end

    // Transfer completes
    apb_transfers++;
    apb_open = 1'b0;
    if (ctl.copy_overlaps(cycle, cycle))
      ous_det_report::error("apb", $sformatf(
                            "transfer at 0x%03h completes during a profile copy", addr));
    due = ctl.apb_due(apb_setup + nominal);
    if (due > apb_setup + nominal) hit("APB access waited for a copy");
    if (cycle != due && !apb_late &&
        !(reset_end >= apb_setup - 1 && cycle <= reset_end + 1 + nominal))
      ous_det_report::error("apb", $sformatf(
                            "transfer at 0x%03h took %0d access cycles, expected %0d",
                            addr,
                            cycle - apb_setup,
                            due - apb_setup
                            ));
    if (apb_vif.mon_cb.pwrite === 1'b1) begin
      bit want_err;
      want_err = ctl.write_error(addr, apb_vif.mon_cb.pstrb);
      if (apb_vif.mon_cb.pslverr !== want_err)
        ous_det_report::error("apb", $sformatf(
                              "write 0x%03h strobes %h: PSLVERR %b, expected %b",
                              addr,
                              apb_vif.mon_cb.pstrb,
                              apb_vif.mon_cb.pslverr,
                              want_err
                              ));
      write_pending = 1'b1;
      write_addr = addr;
      write_data = apb_vif.mon_cb.pwdata;
      write_strb = apb_vif.mon_cb.pstrb;
    end else begin
      bit [31:0] want;
      bit want_err;
      bit check_data;
      ctl.read(addr, want, want_err, check_data);
      if (apb_vif.mon_cb.pslverr !== want_err)
        ous_det_report::error(
            "apb", $sformatf(
            "read 0x%03h: PSLVERR %b, expected %b", addr, apb_vif.mon_cb.pslverr, want_err));
      if (check_data) begin
        apb_reads_checked++;
        if (apb_vif.mon_cb.prdata !== want)
          ous_det_report::error(
              "apb", $sformatf(
              "read 0x%03h: 0x%08h, expected 0x%08h", addr, apb_vif.mon_cb.prdata, want));
      end
    end
  endfunction

  function void take();
    ous_det_sector sector;
    int copies;
    if (next_take >= sectors.size()) begin
      ous_det_report::error("sb", "a sector's first beat issues, but no sector waits for it");
      return;
    end
    sector = sectors[next_take];
    next_take++;
    if (first_accept.exists(sector)) begin
      if (cycle - first_accept[sector] > 2) hit("first beat waited to issue");
      first_accept.delete(sector);
    end
    if (probe_vif.mon_cb.sec_prof !== sector.profile_index)
      ous_det_report::error("sb", $sformatf(
                            "first beat issues with profile %0d, accepted with TDEST %0d",
                            probe_vif.mon_cb.sec_prof,
                            sector.profile_index
                            ));
    copies = ctl.copies;
    ctl.take(cycle, sector);
    if (timing_of.exists(sector)) timing_of[sector].copied = ctl.copies != copies;
    if (sector.zero) hit("invalid-profile sector");
    else if (ctl.copies != copies) hit("set copied");
    else hit("set shared");
  endfunction

  function void hit(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function void cover_sector(ous_det_sector sector);
    int tail;
    tail = sector.bauds % OUS_DET_WIN;
    if (sector.bauds == 0) hit("empty sector");
    if (sector.bauds == 1) hit("sector of one baud");
    if (sector.bauds % 2 == 1) hit("odd sector");
    if (sector.bauds == OUS_DET_WIN || sector.bauds == 2 * OUS_DET_WIN)
      hit("sector of 128 or 256 bauds");
    if (sector.bauds > OUS_DET_WIN && tail > 0 && tail <= OUS_DET_WARM)
      hit("last window of 32 bauds or fewer");
    if (sector.bauds > 0 && sector.bauds % OUS_DET_LANES == 0)
      hit("TLAST with TKEEP 0 after full beats");
    foreach (sector.beats_in[m]) begin
      if (!sector.beats_in[m].last && sector.beats_in[m].keep != '1)
        hit("malformed TKEEP before TLAST");
      if (sector.beats_in[m].last && ((sector.beats_in[m].keep + 1) & sector.beats_in[m].keep) != 0)
        hit("hole in TKEEP on TLAST");
    end
    if (sector.in_bad) hit("input bad flag");
    if (sector.first) hit("first sector after reset");
    if (sector.saturated > 0) hit("saturated LLR");
  endfunction

  function void finish_take();
    ous_det_sector sector;
    bit complete;
    if (next_take == 0 || next_take > sectors.size()) return;
    sector = sectors[next_take-1];
    ctl.finish_take(sector, complete);
    checkable[sector] = complete;
    if (!complete)
      ous_det_report::note("sb", $sformatf(
                           "profile %0d has words never written; its sector's LLRs go unchecked",
                           sector.profile_index
                           ));
  endfunction

  function void monitor_input();
    ous_det_beat b;
    if (!(in_vif.mon_cb.tvalid === 1'b1 && in_vif.mon_cb.tready === 1'b1)) return;
    b = new();
    b.data = in_vif.mon_cb.tdata;
    b.user = in_vif.mon_cb.tuser;
    b.keep = in_vif.mon_cb.tkeep;
    b.last = in_vif.mon_cb.tlast;
    b.dest = in_vif.mon_cb.tdest;
    beats_in++;
    if (open_sector == null) begin
      open_sector = new();
      open_sector.profile_index = b.dest;
      open_sector.first = first_pending;
      first_pending = 1'b0;
      sectors.push_back(open_sector);
      first_accept[open_sector] = cycle;
      if (keep_timing) begin
        timing_of[open_sector] = new();
        timing_of[open_sector].sector = open_sector;
        timing_of[open_sector].idle_cycles = (idle_since >= 0) ? cycle - idle_since : -1;
      end
    end
    open_sector.beats_in.push_back(b);
    if (timing_of.exists(open_sector)) timing_of[open_sector].accepted.push_back(cycle);
    if ((!b.last && b.keep != '1) || (b.last && ((b.keep + 1) & b.keep) != 0)) frame_beats++;
    if (b.last) begin
      tlast_in_cycle[open_sector] = cycle;
      open_sector = null;
    end
  endfunction

  // A sector's expected beats, once its TLAST beat and its profile are known
  function bit ready_to_compare(ous_det_sector sector);
    if (sector.beats_out.size() > 0) return 1'b1;
    if (!tlast_in_cycle.exists(sector) || !checkable.exists(sector)) return 1'b0;
    ous_det_model::detect(sector);
    return 1'b1;
  endfunction

  function void sector_done();
    ous_det_sector sector;
    if (next_done >= sectors.size()) begin
      ous_det_report::error("sb", "a sector is reported written, but none is in flight");
      return;
    end
    sector = sectors[next_done];
    next_done++;
    if (!ready_to_compare(sector)) begin
      ous_det_report::error("sb", "a sector is reported written before its TLAST beat issued");
      return;
    end
    done_info[sector] = probe_vif.mon_cb.sec_info;
    done_sat[sector]  = probe_vif.mon_cb.sec_sat;
    if (probe_vif.mon_cb.sec_info !== sector.info)
      ous_det_report::error("sb", $sformatf(
                            "sector %0d report: SECTOR_INFO 0x%08h, expected 0x%08h",
                            sectors_out + next_done - 1,
                            probe_vif.mon_cb.sec_info,
                            sector.info
                            ));
    if (checkable[sector] && probe_vif.mon_cb.sec_sat !== sector.sat_count)
      ous_det_report::error("sb", $sformatf(
                            "sector report: saturated count %0d, expected %0d",
                            probe_vif.mon_cb.sec_sat,
                            sector.sat_count
                            ));
    ctl.sector_written(cycle, sector);
  endfunction

  function void monitor_output();
    ous_det_beat b;
    b = new();
    b.data = out_vif.mon_cb.tdata;
    b.user = out_vif.mon_cb.tuser;
    b.keep = out_vif.mon_cb.tkeep;
    b.last = out_vif.mon_cb.tlast;
    if (out_vif.mon_cb.tvalid === 1'b1 && out_offered == null) out_beat_first = cycle;

    // A beat offered holds until it transfers, up to the edge that puts the
    // logic in reset
    if (out_offered != null) begin
      if (out_vif.mon_cb.tvalid !== 1'b1 || !b.same(out_offered))
        ous_det_report::error("sb", $sformatf(
                              "output beat %s withdrawn or changed before it transferred",
                              out_offered.image()
                              ));
      out_offered = null;
    end

    if (out_vif.mon_cb.tvalid === 1'b1 && out_vif.mon_cb.tready !== 1'b1) begin
      out_offered = b;
      out_stall_run++;
      if (out_stall_run == 4 * OUS_DET_OUT_DEPTH) hit("output stall longer than the output FIFO");
    end else out_stall_run = 0;
    if (out_vif.mon_cb.tvalid === 1'b1 && out_vif.mon_cb.tlast === 1'b1 && out_tlast_valid < 0)
      out_tlast_valid = cycle;
    if (!(out_vif.mon_cb.tvalid === 1'b1 && out_vif.mon_cb.tready === 1'b1)) return;
    beats_out++;
    out_beats.push_back(b);
    out_valid_cycles.push_back(out_beat_first);
    if (dump_fd != 0) $fdisplay(dump_fd, "O %s", b.image());
    if (b.last) begin
      compare_sector();
      out_beats.delete();
      out_valid_cycles.delete();
      out_tlast_valid = -1;
    end
  endfunction

  function void compare_sector();
    ous_det_sector sector;
    int errors;
    string what;
    if (sectors.size() == 0) begin
      ous_det_report::error("sb", "an output sector with no input sector");
      return;
    end
    sector = sectors.pop_front();
    next_take--;
    next_done--;
    if (next_done < 0) begin
      ous_det_report::error("sb", "an output TLAST beat before its sector was reported written");
      next_done = 0;
    end
    if (next_take < 0) next_take = 0;
    if (!ready_to_compare(sector)) begin
      ous_det_report::error("sb", "an output TLAST beat before its input sector is complete");
      return;
    end
    what = $sformatf("sector %0d (%0d bauds, TDEST %0d)", sectors_out, sector.bauds,
                     sector.profile_index);
    if (timing_of.exists(sector)) begin
      timing_of[sector].index = int'(sectors_out);
      timing_of[sector].valid = out_valid_cycles;
      timings.push_back(timing_of[sector]);
      timing_of.delete(sector);
    end
    sectors_out++;
    cover_sector(sector);
    if (keep_delivered) begin
      string text;
      text = "";
      foreach (out_beats[m]) text = {text, out_beats[m].image(), "\n"};
      delivered.push_back(text);
    end
    if (sector.saturated > 0) saturated_sectors++;
    if (sector.bad) bad_sectors++;
    if (sector.first) begin
      first_sectors++;
      if (out_beats[out_beats.size()-1].user[OUS_DET_BAD_BIT] !== 1'b1)
        ous_det_report::error("sb", {what, ": first sector after reset closes without the bad flag"
                              });
    end

    // Latency from the TLAST input beat to the TLAST output beat
    if (tlast_in_cycle.exists(sector)) begin
      int latency;
      latency = int'(out_tlast_valid - tlast_in_cycle[sector]);
      latency_last = latency;
      latency_count++;
      if (latency > latency_max) latency_max = latency;
      if (latency < latency_min) latency_min = latency;
      if (latency_check && latency > latency_limit)
        ous_det_report::error(
            "latency", $sformatf(
            "%s: %0d cycles from TLAST in to TLAST out, limit %0d", what, latency, latency_limit));
    end

    if (out_beats.size() != sector.beats_out.size()) begin
      ous_det_report::error(
          "sb", $sformatf(
          "%s: %0d output beats, expected %0d", what, out_beats.size(), sector.beats_out.size()));
      return;
    end
    errors = 0;
    foreach (out_beats[m]) begin
      ous_det_beat want;
      ous_det_beat got;
      want = sector.beats_out[m];
      got  = out_beats[m];
      if (!checkable[sector]) begin
        if (got.keep != want.keep || got.last != want.last ||
            got.user[OUS_DET_BAD_BIT] != want.user[OUS_DET_BAD_BIT])
          errors++;
        continue;
      end
      if (!got.same(want)) begin
        errors++;
        if (errors <= 4)
          ous_det_report::error(
              "sb", $sformatf("%s beat %0d: got %s, expected %s", what, m, got.image(), want.image()
              ));
      end
    end
    if (errors > 4)
      ous_det_report::error("sb", $sformatf("%s: %0d beats differ in all", what, errors));

    if (dump_fd != 0) begin
      if (done_info.exists(sector))
        $fdisplay(dump_fd, "I %08h %04h", done_info[sector], done_sat[sector]);
      else ous_det_report::error("sb", {what, ": no internal report for the dump"});
    end
    tlast_in_cycle.delete(sector);
    checkable.delete(sector);
    done_info.delete(sector);
    done_sat.delete(sector);
  endfunction

  function void print_cover(string test_name);
    foreach (covered[name]) $display("COVER %s: %s %0d", test_name, name, covered[name]);
  endfunction

  function void final_check();
    if (!idle())
      ous_det_report::error("sb", $sformatf("%0d sectors still in flight at the end", sectors.size()
                            ));
    if (frame_pulses != frame_beats)
      ous_det_report::error("sb", $sformatf(
                            "%0d malformed beats accepted since reset, %0d frame error events",
                            frame_beats,
                            frame_pulses
                            ));
  endfunction
endclass
