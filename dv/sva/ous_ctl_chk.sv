// APB, zone table and sequencer rules of the control unit
module ous_ctl_chk (
    clk,
    rst_n,
    rd_gate,
    zone_sel,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pready,
    apb_pslverr,
    ctl_sf,
    ctl_zone_stage,
    irq,
    ctl_zone_active,
    ctl_zone_valid,
    ctl_commit_valid,
    ctl_commit_zone,
    ctl_apb_ram_en,
    ctl_apb_ram_addr,
    ctl_copy_ram_en,
    ctl_copy_ram_addr,
    ctl_copy_run,
    ctl_copy_done,
    ctl_stage_zone,
    ctl_stage_valid,
    ctl_stale,
    ctl_lock,
    ctl_status,
    ctl_irq_en,
    itp_freq_lim,
    itp_wrap,
    itp_wrap_valid,
    acq_rb_valid,
    ctl_acq_step
);

  // The shared includes hold every width of the block, and one integer is
  // written as a sized literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_AW = $clog2(OUS_ZONE_WORDS);
  localparam integer ZONE_AW = $clog2(OUS_ZONES);
  localparam integer BANK_BIT = OUS_ZRAM_AW - 1;

  input logic clk;
  input logic rst_n;
  input logic rd_gate;
  input logic [ZONE_AW-1:0] zone_sel;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [OUS_APB_AW-1:0] apb_paddr;
  input logic [31:0] apb_pwdata;
  input logic [3:0] apb_pstrb;
  input logic apb_pready;
  input logic apb_pslverr;
  input logic [OUS_SF_W-1:0] ctl_sf;
  input logic [OUS_ZONE_BITS-1:0] ctl_zone_stage;
  input logic irq;
  input logic [OUS_ZONES-1:0] ctl_zone_active;
  input logic [OUS_ZONES-1:0] ctl_zone_valid;
  input logic ctl_commit_valid;
  input logic [ZONE_AW-1:0] ctl_commit_zone;
  input logic ctl_apb_ram_en;
  input logic [OUS_ZRAM_AW-1:0] ctl_apb_ram_addr;
  input logic ctl_copy_ram_en;
  input logic [OUS_ZRAM_AW-1:0] ctl_copy_ram_addr;
  input logic ctl_copy_run;
  input logic ctl_copy_done;
  input logic [ZONE_AW-1:0] ctl_stage_zone;
  input logic ctl_stage_valid;
  input logic ctl_stale;
  input logic ctl_lock;
  input logic [OUS_ST_W-1:0] ctl_status;
  input logic [OUS_ST_W-1:0] ctl_irq_en;
  input logic itp_freq_lim;
  input logic [1:0] itp_wrap;
  input logic itp_wrap_valid;
  input logic acq_rb_valid;
  input logic [31:0] ctl_acq_step;

  localparam logic [WORD_AW:0] COPY_WORDS = OUS_ZONE_WORDS[WORD_AW:0];
  localparam integer BUS_W = OUS_APB_AW + 1 + 32 + 4;

  logic apb_access;
  logic apb_open;
  logic [BUS_W-1:0] bus_now;
  logic [BUS_W-1:0] bus_last;
  logic gate_seen;
  logic rise_last;
  logic live;
  logic armed;
  logic zone_bad;
  logic copy_may_start;
  logic staged_valid_now;
  logic [OUS_ZONES-1:0] active_next;
  logic [WORD_AW:0] copy_run_words;
  logic [OUS_ZRAM_AW-1:WORD_AW] copy_read_zone;

  assign apb_access = apb_psel && apb_penable;
  assign apb_open = apb_psel && !(apb_penable && apb_pready);
  assign bus_now = {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb};
  assign zone_bad = ctl_stale || ctl_copy_run || !ctl_stage_valid || (zone_sel != ctl_stage_zone);
  assign copy_may_start = !rd_gate && !ctl_lock && !apb_access &&
      (ctl_stale || zone_sel != ctl_stage_zone);
  assign staged_valid_now = ctl_zone_valid[ctl_stage_zone];
  assign active_next = ctl_zone_active ^
      (ctl_commit_valid ? (OUS_ZONES'(1) << ctl_commit_zone) : '0);

  // The properties run from the first cycle after a reset has been seen.
  // They are disabled by a flop rather than by rst_n itself, so the reset
  // stays a purely asynchronous net, and the flop is armed only by a real
  // reset, so a random or unknown start state before it goes unchecked.
  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // Previous cycle as the unit saw it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_last  <= '0;
      gate_seen <= 1'b0;
      rise_last <= 1'b0;
      live      <= 1'b0;
    end else begin
      bus_last  <= bus_now;
      gate_seen <= rd_gate;
      rise_last <= rd_gate && !gate_seen;
      live      <= armed;
    end
  end

  // Words read in order by the current copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_run_words <= '0;
      copy_read_zone <= '0;
    end else if (ctl_copy_ram_en) begin
      copy_read_zone <= ctl_copy_ram_addr[OUS_ZRAM_AW-1:WORD_AW];
      if (ctl_copy_ram_addr[WORD_AW-1:0] == '0) begin
        copy_run_words <= 1;
      end else if (ctl_copy_ram_addr[WORD_AW-1:0] == copy_run_words[WORD_AW-1:0] &&
                   ctl_copy_ram_addr[OUS_ZRAM_AW-1:WORD_AW] == copy_read_zone) begin
        copy_run_words <= copy_run_words + 1'b1;
      end else begin
        copy_run_words <= '0;
      end
    end else if (!ctl_copy_run) begin
      copy_run_words <= '0;
    end
  end

  // APB slave rules, PREADY low in reset and in the first cycle after it
  a_pready_reset :
  assert property (@(posedge clk) armed && !live |-> !apb_pready && !apb_pslverr);

  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (live !== 1'b1) apb_pslverr |-> apb_pready);

  a_copy_waits :
  assert property (@(posedge clk) disable iff (live !== 1'b1) ctl_copy_run |-> !apb_pready);

  // APB master rules, assumed of the bus and checked here
  a_bus_setup_access :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_bus_access_held :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      apb_open |=> apb_psel && apb_penable && bus_now == bus_last);

  a_bus_enable_select :
  assert property (@(posedge clk) disable iff (live !== 1'b1) apb_penable |-> apb_psel);

  // Zone table port
  a_ram_one_user :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      !(ctl_apb_ram_en && (ctl_copy_ram_en || ctl_copy_run)));

  a_copy_live_bank :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_copy_ram_en |-> ctl_copy_ram_addr[BANK_BIT] ==
      ctl_zone_active[ctl_copy_ram_addr[WORD_AW+:ZONE_AW]]);

  a_apb_shadow_bank :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_apb_ram_en |-> ctl_apb_ram_addr[BANK_BIT] !=
      ctl_zone_active[ctl_apb_ram_addr[WORD_AW+:ZONE_AW]]);

  a_apb_ram_in_access :
  assert property (@(posedge clk) disable iff (live !== 1'b1) ctl_apb_ram_en |-> apb_access);

  // Copy timing
  a_copy_start :
  assert property (@(posedge clk) disable iff (live !== 1'b1) !ctl_copy_run ##1 ctl_copy_run |-> $past(
      copy_may_start
  ));

  a_copy_whole :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_copy_done |-> copy_run_words == COPY_WORDS && !ctl_copy_ram_en);

  a_copy_restart :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_copy_run && zone_sel != ctl_stage_zone |-> !ctl_copy_done ##1
      ctl_copy_run && ctl_stage_zone == $past(
      zone_sel
  ));

  a_copy_fresh :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_copy_done |=> !ctl_stale && !ctl_copy_run && ctl_stage_valid == $past(
      staged_valid_now
  ));

  a_stage_held :
  assert property (@(posedge clk) disable iff (live !== 1'b1) !$past(
      ctl_copy_run
  ) |-> $stable(
      ctl_zone_stage
  ));

  a_lock_no_copy :
  assert property (@(posedge clk) disable iff (live !== 1'b1) !(ctl_lock && ctl_copy_run));

  // Active bank flips only on commit
  a_active_commit :
  assert property (@(posedge clk) disable iff (live !== 1'b1) ctl_zone_active == $past(
      active_next
  ));

  a_commit_from_bus :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_commit_valid |-> apb_access && apb_pready && apb_pwrite && !apb_pslverr &&
      apb_paddr == OUS_REG_ZONE_COMMIT);

  // Sector flags
  a_zerr_at_rise :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_sf[OUS_SF_START] |-> ctl_sf[OUS_SF_ZERR] == $past(
      zone_bad
  ));

  a_start_on_rise :
  assert property (@(posedge clk) disable iff (live !== 1'b1) ctl_sf[OUS_SF_START] == rise_last);

  a_zerr_beat :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_sf[OUS_SF_ZERR] |-> ctl_sf[OUS_SF_START] && ctl_sf[OUS_SF_END] &&
      !ctl_sf[OUS_SF_ACTIVE]);

  a_active_gate :
  assert property (@(posedge clk) disable iff (live !== 1'b1) ctl_sf[OUS_SF_ACTIVE] |-> $past(
      rd_gate
  ));

  a_end_after_active :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_sf[OUS_SF_END] && !ctl_sf[OUS_SF_ZERR] |->
      !ctl_sf[OUS_SF_ACTIVE] && $past(
      !rd_gate && ctl_sf[OUS_SF_ACTIVE]
  ));

  // Interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (live !== 1'b1) irq == $past(
      |(ctl_status & ctl_irq_en)
  ));

  // Frequency limit events are sticky in STATUS
  a_freq_lim_status :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      itp_freq_lim |=> ctl_status[OUS_ST_FREQ_LIM]);

  // The hand-off's m lands in ACQ_STEP a cycle after the other fields,
  // which leave it 0
  a_acq_wrap :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      itp_wrap_valid && !acq_rb_valid |=> ctl_acq_step[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W] == $past(
      itp_wrap
  ));

  a_acq_wrap_clear :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      acq_rb_valid |=> ctl_acq_step[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W] == '0);

  c_freq_lim :
  cover property (@(posedge clk) disable iff (live !== 1'b1) itp_freq_lim);
  c_copy_done :
  cover property (@(posedge clk) disable iff (live !== 1'b1) ctl_copy_done);
  c_zerr_copy :
  cover property (@(posedge clk) disable iff (live !== 1'b1) ctl_sf[OUS_SF_ZERR] && $past(
      ctl_copy_run
  ));
  c_copy_restart :
  cover property (@(posedge clk) disable iff (live !== 1'b1) ctl_copy_run && zone_sel != ctl_stage_zone);
  c_apb_copy_wait :
  cover property (@(posedge clk) disable iff (live !== 1'b1) apb_access && ctl_copy_run);

endmodule

bind ous_ctl ous_ctl_chk u_ctl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_gate          (rd_gate),
    .zone_sel         (zone_sel),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_pstrb        (apb_pstrb),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .ctl_sf           (ctl_sf),
    .ctl_zone_stage   (ctl_zone_stage),
    .irq              (irq),
    .ctl_zone_active  (ctl_zone_active),
    .ctl_zone_valid   (ctl_zone_valid),
    .ctl_commit_valid (ctl_commit_valid),
    .ctl_commit_zone  (ctl_commit_zone),
    .ctl_apb_ram_en   (ctl_apb_ram_en),
    .ctl_apb_ram_addr (ctl_apb_ram_addr),
    .ctl_copy_ram_en  (ctl_copy_ram_en),
    .ctl_copy_ram_addr(ctl_copy_ram_addr),
    .ctl_copy_run     (ctl_copy_run),
    .ctl_copy_done    (ctl_copy_done),
    .ctl_stage_zone   (u_seq.ctl_stage_zone),
    .ctl_stage_valid  (u_seq.ctl_stage_valid),
    .ctl_stale        (u_seq.ctl_stale),
    .ctl_lock         (u_seq.ctl_lock),
    .ctl_status       (u_regs.ctl_status),
    .ctl_irq_en       (u_regs.ctl_irq_en),
    .itp_freq_lim     (itp_freq_lim),
    .itp_wrap         (itp_wrap),
    .itp_wrap_valid   (itp_wrap_valid),
    .acq_rb_valid     (acq_rb_valid),
    .ctl_acq_step     (u_regs.ctl_acq_step)
);
