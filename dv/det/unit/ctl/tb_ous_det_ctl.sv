// Unit testbench of the detector's control unit
`timescale 1ns / 1ps

module tb_ous_det_ctl;

  localparam int Profiles = 16;
  localparam int Words = 25;
  localparam int Sets = 2;
  localparam int SetBits = Words * 32;
  localparam int LoadCycles = 8;
  localparam int LoadRows = 7;

  // Register map, from the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqEn = 12'h00C;
  localparam logic [11:0] RegCommit = 12'h010;
  localparam logic [11:0] RegActive = 12'h014;
  localparam logic [11:0] RegValid = 12'h018;
  localparam logic [11:0] RegInval = 12'h01C;
  localparam logic [11:0] RegSetStatus = 12'h020;
  localparam logic [11:0] RegSectorInfo = 12'h024;
  localparam logic [11:0] RegSatCount = 12'h028;
  localparam logic [11:0] RegSectorCount = 12'h02C;
  localparam logic [11:0] ProfBase = 12'h800;
  localparam logic [31:0] IdValue = 32'h4F44_0100;
  localparam logic [31:0] ConfigValue = 32'h0020_1006;

  logic clk;
  logic rst_n;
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
  logic irq;
  logic in_sec_req;
  logic [3:0] in_sec_prof;
  logic ctl_sec_grant;
  logic ctl_sec_set;
  logic ctl_sec_zero;
  logic in_sec_take;
  logic in_frame_err;
  logic [Sets*SetBits-1:0] ctl_set_data;
  logic [Sets-1:0] ctl_set_ready;
  logic out_sec_done;
  logic [31:0] out_sec_info;
  logic [15:0] out_sec_sat;
  logic out_sec_set_use;
  logic out_sec_set;

  ous_det_ctl dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .in_sec_req     (in_sec_req),
      .in_sec_prof    (in_sec_prof),
      .ctl_sec_grant  (ctl_sec_grant),
      .ctl_sec_set    (ctl_sec_set),
      .ctl_sec_zero   (ctl_sec_zero),
      .in_sec_take    (in_sec_take),
      .in_frame_err   (in_frame_err),
      .ctl_set_data   (ctl_set_data),
      .ctl_set_ready  (ctl_set_ready),
      .out_sec_done   (out_sec_done),
      .out_sec_info   (out_sec_info),
      .out_sec_sat    (out_sec_sat),
      .out_sec_set_use(out_sec_set_use),
      .out_sec_set    (out_sec_set)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  string test_name;
  int errors;
  longint cycle;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Reference model, cycle by cycle from the specification
  logic [31:0] mem[2][Profiles][32];
  logic [Profiles-1:0] m_active;
  logic [Profiles-1:0] m_valid;
  logic [4:0] m_status;
  logic [4:0] m_irq_en;
  logic m_irq;
  logic [24:0] m_info;
  logic [15:0] m_sat;
  logic [15:0] m_count;
  logic [3:0] m_set_prof[Sets];
  bit m_loaded[Sets];
  bit m_loading[Sets];
  bit m_stale[Sets];
  int m_set_count[Sets];
  bit m_last_set;
  longint m_copy_start;
  bit m_copy_set;
  logic [SetBits-1:0] m_copy_words;
  logic [SetBits-1:0] m_set_words[Sets];
  logic [31:0] m_set_status_last;

  // Events seen one cycle ago, that reach their registers now
  bit ev_done;
  bit ev_prof_err;
  bit ev_load_done;
  logic [24:0] ev_info;
  logic [15:0] ev_sat;

  function automatic bit copy_run(longint at);
    return m_copy_start >= 0 && at >= m_copy_start && at < m_copy_start + LoadCycles;
  endfunction

  function automatic bit load_reading(longint at);
    return m_copy_start >= 0 && at >= m_copy_start && at < m_copy_start + LoadRows;
  endfunction

  function automatic logic [31:0] set_status_now();
    logic [31:0] value = '0;
    for (int s = 0; s < Sets; s++) begin
      value[16*s+:4] = m_set_prof[s];
      value[16*s+4] = m_loaded[s];
      value[16*s+5] = m_loading[s];
      value[16*s+8+:8] = 8'(m_set_count[s]);
    end
    return value;
  endfunction

  task automatic model_reset();
    m_active = '0;
    m_valid = '0;
    m_status = '0;
    m_irq_en = '0;
    m_irq = 1'b0;
    m_info = '0;
    m_sat = '0;
    m_count = '0;
    for (int s = 0; s < Sets; s++) begin
      m_set_prof[s] = '0;
      m_loaded[s] = 1'b0;
      m_loading[s] = 1'b0;
      m_stale[s] = 1'b0;
      m_set_count[s] = 0;
    end
    m_last_set = 1'b1;
    m_copy_start = -1;
    ev_done = 1'b0;
    ev_prof_err = 1'b0;
    ev_load_done = 1'b0;
    m_set_status_last = '0;
  endtask

  // Expected set choice for the request now at the skid head
  task automatic choose(input logic [3:0] prof, output bit grant, output bit set, output bit zero,
                        output bit copy);
    int share = -1;
    zero = !m_valid[prof];
    for (int s = 0; s < Sets; s++) begin
      if ((m_loaded[s] || m_loading[s]) && !m_stale[s] && m_set_prof[s] == prof) share = s;
    end
    copy = !zero && share < 0;
    set = (share >= 0) ? 1'(share) : !m_last_set;
    grant = zero || share >= 0 ||
        (m_set_count[set] == 0 && (!copy_run(cycle) || cycle == m_copy_start + LoadCycles - 1));
  endtask

  // APB monitor state
  longint access_start;
  bit access_open;
  longint reset_end_cycle;

  function automatic bit may_complete(bit table_read);
    if (copy_run(cycle) || cycle == reset_end_cycle) return 1'b0;
    if (table_read) return cycle > access_start && !load_reading(cycle - 1);
    return 1'b1;
  endfunction

  function automatic bit expect_error(bit write, logic [11:0] addr, logic [3:0] strb);
    if (addr[1:0] != 2'b00) return 1'b1;
    if (addr >= ProfBase) return addr[6:2] >= Words || (write && strb != 4'hF);
    case (addr)
      RegId, RegConfig, RegActive, RegValid, RegSetStatus, RegSectorInfo, RegSatCount,
          RegSectorCount:
      return write;
      RegStatus, RegIrqEn, RegCommit, RegInval: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [31:0] expect_read(logic [11:0] addr);
    if (addr >= ProfBase) return mem[!m_active[addr[10:7]]][addr[10:7]][addr[6:2]];
    case (addr)
      RegId: return IdValue;
      RegConfig: return ConfigValue;
      RegStatus: return 32'(m_status);
      RegIrqEn: return 32'(m_irq_en);
      RegActive: return 32'(m_active);
      RegValid: return 32'(m_valid);
      RegSetStatus: return m_set_status_last;
      RegSectorInfo: return 32'(m_info);
      RegSatCount: return 32'(m_sat);
      RegSectorCount: return 32'(m_count);
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Counters of what the run saw
  int n_reads;
  int n_writes;
  int n_errors_seen;
  int n_copies;
  int n_shares;
  int n_zero;
  int n_waits;
  int n_copy_waits;
  int n_done;

  // Checks of cycle `cycle`, then the model steps to the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      bit grant_exp, set_exp, zero_exp, copy_exp;
      bit done_now;
      bit table_read;
      bit err_exp;
      logic [4:0] clear;
      logic [Profiles-1:0] commit_mask;
      logic [Profiles-1:0] inval_mask;
      bit irq_next;

      irq_next = |(m_status & m_irq_en);

      // Ready bits and set words
      for (int s = 0; s < Sets; s++) begin
        if (ctl_set_ready[s] !== m_loaded[s])
          fail($sformatf("set %0d ready %b, expected %b", s, ctl_set_ready[s], m_loaded[s]));
        if (m_loaded[s] && ctl_set_data[SetBits*s+:SetBits] !== m_set_words[s])
          fail($sformatf("set %0d words differ from the live bank copied", s));
      end
      if (irq !== m_irq) fail($sformatf("irq %b, expected %b", irq, m_irq));

      // Set choice
      choose(in_sec_prof, grant_exp, set_exp, zero_exp, copy_exp);
      if (in_sec_req) begin
        if (ctl_sec_grant !== grant_exp)
          fail($sformatf(
               "grant %b, expected %b (profile %0d)", ctl_sec_grant, grant_exp, in_sec_prof));
        if (ctl_sec_zero !== zero_exp)
          fail($sformatf("zero %b, expected %b", ctl_sec_zero, zero_exp));
        if (!zero_exp && ctl_sec_set !== set_exp)
          fail($sformatf("set %b, expected %b", ctl_sec_set, set_exp));
        if (!grant_exp) n_waits++;
        if (!grant_exp && copy_run(cycle)) n_copy_waits++;
      end

      // APB completion, timing and data
      commit_mask = '0;
      inval_mask = '0;
      clear = '0;
      if (apb_psel && apb_penable && !access_open) begin
        access_open  = 1'b1;
        access_start = cycle;
      end
      if (apb_pready && !(apb_psel && apb_penable)) fail("PREADY outside an access phase");
      if (access_open) begin
        err_exp = expect_error(apb_pwrite, apb_paddr, apb_pstrb);
        table_read = !apb_pwrite && !err_exp && apb_paddr >= ProfBase;
        if (apb_pready && !may_complete(table_read)) fail("access completed early");
        if (!apb_pready && may_complete(table_read))
          fail($sformatf("access to %03h did not complete when it could", apb_paddr));
      end
      if (access_open && apb_pready) begin
        access_open = 1'b0;
        err_exp = expect_error(apb_pwrite, apb_paddr, apb_pstrb);
        if (apb_pslverr !== err_exp)
          fail($sformatf("PSLVERR %b at %03h, expected %b", apb_pslverr, apb_paddr, err_exp));
        if (err_exp) n_errors_seen++;
        if (!apb_pwrite) begin
          n_reads++;
          if (apb_prdata !== (err_exp ? 32'h0 : expect_read(apb_paddr)))
            fail($sformatf(
                 "read %03h gave %08h, expected %08h",
                 apb_paddr,
                 apb_prdata,
                 err_exp ? 32'h0 : expect_read(
                     apb_paddr
                 )
                 ));
        end else if (!err_exp) begin
          n_writes++;
          if (apb_paddr >= ProfBase) begin
            mem[!m_active[apb_paddr[10:7]]][apb_paddr[10:7]][apb_paddr[6:2]] = apb_pwdata;
          end else begin
            case (apb_paddr)
              RegStatus: clear = apb_pwdata[4:0] & strb_mask(apb_pstrb);
              RegIrqEn:
              m_irq_en = (m_irq_en & ~strb_mask(apb_pstrb)) |
                  (apb_pwdata[4:0] & strb_mask(apb_pstrb));
              RegCommit: if (apb_pstrb[0]) commit_mask = 16'h1 << apb_pwdata[3:0];
              RegInval: inval_mask = apb_pwdata[15:0] & strb_mask(apb_pstrb);
              default: ;
            endcase
          end
        end
      end

      // Next cycle of the model
      m_irq = irq_next;
      m_status = (m_status & ~clear) | {ev_load_done, ev_done && ev_sat != 0, in_frame_err,
                                        ev_prof_err, ev_done};
      if (ev_done) begin
        m_info  = ev_info;
        m_sat   = ev_sat;
        m_count = m_count + 1'b1;
      end
      ev_done = out_sec_done;
      ev_info = out_sec_info[24:0];
      ev_sat = out_sec_sat;
      ev_prof_err = in_sec_take && zero_exp;
      ev_load_done = m_copy_start >= 0 && cycle == m_copy_start + LoadCycles - 1;
      m_set_status_last = set_status_now();

      if (ev_load_done) begin
        m_loaded[m_copy_set] = 1'b1;
        m_loading[m_copy_set] = 1'b0;
        m_set_words[m_copy_set] = m_copy_words;
      end
      for (int s = 0; s < Sets; s++) begin
        if (commit_mask[m_set_prof[s]]) m_stale[s] = 1'b1;
      end
      if (out_sec_done && out_sec_set_use) begin
        if (m_set_count[out_sec_set] == 0) fail("sector done on a set with no sector");
        m_set_count[out_sec_set]--;
      end
      if (in_sec_take) begin
        if (!in_sec_req || !grant_exp) fail("take without a grant");
        if (zero_exp) n_zero++;
        else begin
          m_set_count[set_exp]++;
          m_last_set = set_exp;
        end
        if (copy_exp) begin
          n_copies++;
          m_set_prof[set_exp] = in_sec_prof;
          m_loaded[set_exp] = 1'b0;
          m_loading[set_exp] = 1'b1;
          m_stale[set_exp] = 1'b0;
          m_copy_start = cycle + 1;
          m_copy_set = set_exp;
        end else if (!zero_exp) n_shares++;
      end
      m_active = m_active ^ commit_mask;
      m_valid  = (m_valid & ~inval_mask) | commit_mask;

      // The copy reads the live bank as it stands when it starts
      if (in_sec_take && copy_exp) begin
        for (int w = 0; w < Words; w++)
        m_copy_words[32*w+:32] = mem[m_active[in_sec_prof]][in_sec_prof][w];
      end
      if (out_sec_done) n_done++;
    end
    cycle++;
  end

  // APB driver
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = strb;
    apb_pprot = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    rdata = apb_prdata;
    #0.1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwdata = 32'($urandom);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, 4'hF, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb(1'b0, addr, 32'h0, 4'($urandom), data);
  endtask

  // Fills both banks of every profile and leaves each valid
  task automatic load_table();
    logic [31:0] unused;
    for (int bank = 0; bank < 2; bank++) begin
      for (int p = 0; p < Profiles; p++) begin
        for (int w = 0; w < Words; w++) apb_write(ProfBase + 12'(128 * p + 4 * w), $urandom);
        apb_write(RegCommit, 32'(p));
      end
    end
  endtask

  // Sector traffic: the input unit's request and take, the output unit's
  // report of each sector in order
  typedef struct {
    bit set_use;
    bit set;
    int due;
  } sector_t;

  sector_t flight[$];
  bit traffic_on;
  int take_pct;
  int frame_pct;
  int prof_span;
  int done_min;
  int done_max;
  bit req_pending;

  task automatic traffic_reset();
    flight.delete();
    in_sec_req = 1'b0;
    in_sec_prof = '0;
    in_sec_take = 1'b0;
    in_frame_err = 1'b0;
    out_sec_done = 1'b0;
    out_sec_info = '0;
    out_sec_sat = '0;
    out_sec_set_use = 1'b0;
    out_sec_set = 1'b0;
    req_pending = 1'b0;
  endtask

  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      // Output unit reports the oldest sector once its set is loaded
      out_sec_done = 1'b0;
      if (flight.size() > 0 && flight[0].due <= cycle &&
          (!flight[0].set_use || ctl_set_ready[flight[0].set]) && $urandom_range(
              3
          ) != 0) begin
        sector_t head;
        head = flight.pop_front();
        out_sec_done = 1'b1;
        out_sec_set_use = head.set_use;
        out_sec_set = head.set;
        out_sec_info = $urandom;
        out_sec_sat = ($urandom_range(3) == 0) ? 16'($urandom) : 16'h0;
      end else begin
        out_sec_set_use = 1'($urandom);
        out_sec_set = 1'($urandom);
        out_sec_info = $urandom;
        out_sec_sat = 16'($urandom);
      end

      // Input unit request, held until it is taken
      if (!req_pending && $urandom_range(99) < 30) begin
        req_pending = 1'b1;
        in_sec_prof = 4'($urandom_range(prof_span - 1));
      end
      in_sec_req   = req_pending;
      in_frame_err = $urandom_range(99) < frame_pct;
      in_sec_take  = 1'b0;
      #0.3;
      if (req_pending && ctl_sec_grant && $urandom_range(99) < take_pct) begin
        sector_t entry;
        in_sec_take = 1'b1;
        entry.set_use = !ctl_sec_zero;
        entry.set = ctl_sec_set;
        entry.due = int'(cycle) + $urandom_range(done_max, done_min);
        flight.push_back(entry);
        req_pending = 1'b0;
      end
    end else begin
      in_sec_req   = 1'b0;
      in_sec_take  = 1'b0;
      out_sec_done = 1'b0;
      in_frame_err = 1'b0;
    end
  end

  // Random register traffic
  task automatic apb_random(int count);
    logic [31:0] data;
    logic [11:0] addr;
    for (int i = 0; i < count; i++) begin
      int kind = $urandom_range(99);
      if (kind < 30) begin
        addr = 12'(4 * $urandom_range(12));
        apb_read(addr, data);
      end else if (kind < 38) begin
        apb_write(RegCommit, 32'($urandom_range(prof_span - 1)));
      end else if (kind < 42) begin
        apb(1'b1, RegInval, 32'h1 << $urandom_range(prof_span - 1), 4'($urandom), data);
      end else if (kind < 52) begin
        apb(1'b1, RegStatus, $urandom, 4'($urandom), data);
      end else if (kind < 58) begin
        apb(1'b1, RegIrqEn, $urandom, 4'($urandom), data);
      end else if (kind < 72) begin
        addr = ProfBase + 12'(128 * $urandom_range(Profiles - 1) + 4 * $urandom_range(Words - 1));
        apb_write(addr, $urandom);
      end else if (kind < 86) begin
        addr = ProfBase + 12'(128 * $urandom_range(Profiles - 1) + 4 * $urandom_range(Words - 1));
        apb_read(addr, data);
      end else if (kind < 92) begin
        addr = 12'($urandom);
        apb(1'($urandom), addr, $urandom, 4'($urandom), data);
      end else begin
        repeat ($urandom_range(6)) @(negedge clk);
      end
    end
  endtask

  task automatic wait_drained();
    int limit = 2000;
    while ((flight.size() > 0 || req_pending) && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("sectors did not drain");
  endtask

  // Directed checks of register behaviour
  task automatic test_regs();
    logic [31:0] data;
    apb_read(RegId, data);
    apb_read(RegConfig, data);
    for (int a = 0; a < 12'h40; a += 4) apb_read(12'(a), data);
    apb_write(RegId, 32'h1234);
    apb_write(RegSetStatus, 32'hFFFF_FFFF);
    apb(1'b0, 12'h006, 0, 4'hF, data);
    apb(1'b1, RegIrqEn, 32'h1F, 4'h0, data);
    apb(1'b1, RegIrqEn, 32'h1F, 4'h2, data);
    apb(1'b1, RegIrqEn, 32'h1F, 4'h1, data);
    apb_read(RegIrqEn, data);
    apb(1'b1, RegCommit, 32'h3, 4'h2, data);
    apb_read(RegValid, data);
    apb(1'b1, ProfBase + 12'h004, 32'h55, 4'h7, data);
    apb(1'b1, ProfBase + 12'h064, 32'h55, 4'hF, data);
    apb(1'b0, ProfBase + 12'h07C, 32'h0, 4'hF, data);
    apb(1'b0, 12'h7FC, 32'h0, 4'hF, data);
    load_table();
    apb_read(RegActive, data);
    apb_read(RegValid, data);
    for (int p = 0; p < Profiles; p += 5) begin
      for (int w = 0; w < Words; w += 3) apb_read(ProfBase + 12'(128 * p + 4 * w), data);
    end
    apb(1'b1, RegInval, 32'hFFFF_00F0, 4'h1, data);
    apb_read(RegValid, data);
    apb(1'b1, RegInval, 32'h0000_FF00, 4'h2, data);
    apb_read(RegValid, data);
    apb_read(RegCommit, data);
    apb_read(RegInval, data);
  endtask

  // Dense reads of the timed registers around sector events, with
  // completions on every cycle parity
  task automatic test_timing(int count);
    logic [31:0] data;
    logic [11:0] timed[7] = '{
        RegStatus,
        RegSetStatus,
        RegSectorInfo,
        RegSatCount,
        RegSectorCount,
        RegActive,
        RegValid
    };
    load_table();
    apb_write(RegIrqEn, 32'h1F);
    traffic_on = 1'b1;
    frame_pct  = 2;
    done_min   = 0;
    done_max   = 12;
    for (int i = 0; i < count; i++) begin
      int kind = $urandom_range(99);
      prof_span = 1 + (i / 200) % 5;
      if (kind < 80) apb_read(timed[$urandom_range(6)], data);
      else if (kind < 88) apb(1'b1, RegStatus, $urandom, 4'hF, data);
      else if (kind < 94) apb_write(RegCommit, 32'($urandom_range(prof_span - 1)));
      else if (kind < 96) apb_write(RegInval, 32'h1 << $urandom_range(prof_span - 1));
      else @(negedge clk);
    end
    traffic_on = 1'b0;
    traffic_reset();
  endtask

  // Reset in mid-traffic. The next access has its setup or its access
  // phase in the first cycle after reset.
  task automatic reset_now();
    logic [31:0] data;
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    access_open = 1'b0;
    traffic_reset();
    model_reset();
    repeat ($urandom_range(3, 1)) @(negedge clk);
    if ($urandom_range(1)) begin
      apb_psel   = 1'b1;
      apb_pwrite = 1'b0;
      apb_paddr  = RegStatus;
      @(posedge clk);
      #0.1 rst_n = 1'b1;
      reset_end_cycle = cycle;
      @(negedge clk);
      apb_penable = 1'b1;
      do @(posedge clk); while (apb_pready !== 1'b1);
      #0.1;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
    end else begin
      @(posedge clk);
      #0.1 rst_n = 1'b1;
      reset_end_cycle = cycle;
      apb_read(RegSetStatus, data);
    end
  endtask

  initial begin
    int cycles;
    logic [31:0] data;
    errors = 0;
    cycle = 0;
    access_open = 1'b0;
    reset_end_cycle = -1;
    traffic_on = 1'b0;
    take_pct = 80;
    frame_pct = 3;
    prof_span = 4;
    done_min = 1;
    done_max = 40;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    for (int b = 0; b < 2; b++)
    for (int p = 0; p < Profiles; p++) for (int w = 0; w < 32; w++) mem[b][p][w] = 'x;
    traffic_reset();
    model_reset();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 400;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    reset_end_cycle = cycle;

    case (test_name)
      "regs":   test_regs();
      "timing": test_timing(cycles);
      "random", "short", "reset": begin
        if (test_name == "short") begin
          done_min = 0;
          done_max = 3;
        end
        load_table();
        traffic_on = 1'b1;
        for (int round = 0; round < cycles / 100; round++) begin
          prof_span = 1 + $urandom_range(Profiles - 1);
          if (test_name == "short") prof_span = 2 + $urandom_range(2);
          apb_random(100);
          if (test_name == "reset" && round % 3 == 2) begin
            reset_now();
            load_table();
          end
        end
        traffic_on = 1'b0;
        traffic_reset();
      end
      default:  fail({"unknown test ", test_name});
    endcase
    repeat (20) @(negedge clk);

    $display("%s: %0d reads, %0d writes, %0d errors, %0d copies, %0d shares, %0d invalid",
             test_name, n_reads, n_writes, n_errors_seen, n_copies, n_shares, n_zero);
    $display("%s: %0d sectors done, %0d waiting cycles, %0d of them behind a copy", test_name,
             n_done, n_waits, n_copy_waits);
    if (n_reads == 0 || n_writes == 0) fail("the run made no access");
    if (test_name != "regs" && (n_copies == 0 || n_shares == 0 || n_done == 0))
      fail("the run exercised no copy, share or sector");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
