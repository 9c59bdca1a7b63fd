// APB, loader and active-set rules of the detector's control unit
module ous_det_ctl_chk (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pready,
    apb_pslverr,
    irq,
    in_sec_req,
    ctl_sec_grant,
    ctl_sec_set,
    ctl_sec_zero,
    in_sec_take,
    ctl_set_data,
    ctl_set_ready,
    out_sec_done,
    out_sec_set_use,
    out_sec_set,
    ctl_table_rd,
    ctl_table_we,
    ctl_load_reading,
    ctl_shared,
    ctl_copy_run,
    ctl_load_cnt,
    ctl_load_set,
    ctl_set_count,
    ctl_status,
    ctl_irq_en
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(OUS_DET_SETS);
  localparam integer LOAD_CNT_W = $clog2(OUS_DET_LOAD_CYCLES);
  localparam integer BUS_W = OUS_DET_APB_AW + 1 + 32 + 4;
  localparam logic [LOAD_CNT_W-1:0] LOAD_LAST = LOAD_CNT_W'(OUS_DET_LOAD_CYCLES - 1);
  localparam logic [OUS_DET_SET_CNT_W-1:0] COUNT_MAX = '1;

  input logic clk;
  input logic rst_n;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [OUS_DET_APB_AW-1:0] apb_paddr;
  input logic [31:0] apb_pwdata;
  input logic [3:0] apb_pstrb;
  input logic apb_pready;
  input logic apb_pslverr;
  input logic irq;
  input logic in_sec_req;
  input logic ctl_sec_grant;
  input logic [SET_W-1:0] ctl_sec_set;
  input logic ctl_sec_zero;
  input logic in_sec_take;
  input logic [OUS_DET_SETS*OUS_DET_PROF_BITS-1:0] ctl_set_data;
  input logic [OUS_DET_SETS-1:0] ctl_set_ready;
  input logic out_sec_done;
  input logic out_sec_set_use;
  input logic [SET_W-1:0] out_sec_set;
  input logic ctl_table_rd;
  input logic ctl_table_we;
  input logic ctl_load_reading;
  input logic ctl_shared;
  input logic ctl_copy_run;
  input logic [LOAD_CNT_W-1:0] ctl_load_cnt;
  input logic [SET_W-1:0] ctl_load_set;
  input logic [OUS_DET_SETS*OUS_DET_SET_CNT_W-1:0] ctl_set_count;
  input logic [OUS_DET_ST_W-1:0] ctl_status;
  input logic [OUS_DET_ST_W-1:0] ctl_irq_en;

  logic apb_open;
  logic [BUS_W-1:0] bus_now;
  logic [BUS_W-1:0] bus_last;
  logic live;
  logic armed;
  logic copy_last;
  logic copy_begin;
  logic copy_last_seen;

  assign apb_open = apb_psel && !(apb_penable && apb_pready);
  assign bus_now = {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb};
  assign copy_last = ctl_copy_run && ctl_load_cnt == LOAD_LAST;
  assign copy_begin = ctl_copy_run && ctl_load_cnt == '0;

  // The properties run from the first cycle after a reset has been seen.
  // They are disabled by a flop rather than by rst_n itself, so the reset
  // stays a purely asynchronous net, and a random start state before the
  // first reset goes unchecked.
  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_last       <= '0;
      live           <= 1'b0;
      copy_last_seen <= 1'b0;
    end else begin
      bus_last       <= bus_now;
      live           <= armed;
      copy_last_seen <= copy_last;
    end
  end

  // APB slave rules, nothing completes in reset or in the first cycle after
  a_pready_reset :
  assert property (@(posedge clk) armed && !live |-> !apb_pready && !apb_pslverr);

  a_pready_access :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      apb_pready |-> apb_psel && apb_penable);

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

  // Profile RAM has one user a cycle
  a_ram_one_user :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      !(ctl_load_reading && (ctl_table_rd || ctl_table_we)));

  // Loader runs its whole length, and only a copy raises a set's ready bit
  a_copy_length :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      copy_begin |-> ctl_copy_run [* OUS_DET_LOAD_CYCLES]);

  // Input unit takes only a granted request
  a_take_granted :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      in_sec_take |-> in_sec_req && ctl_sec_grant);

  a_take_no_zero_set :
  assert property (@(posedge clk) disable iff (live !== 1'b1)
      in_sec_take && !ctl_sec_zero |=> ctl_set_ready[$past(
      ctl_sec_set
  )] || ctl_copy_run);

  generate
    for (genvar s = 0; s < OUS_DET_SETS; s++) begin : g_set
      logic [OUS_DET_SET_CNT_W-1:0] count;
      logic [OUS_DET_PROF_BITS-1:0] data;

      assign count = ctl_set_count[OUS_DET_SET_CNT_W*s+:OUS_DET_SET_CNT_W];
      assign data  = ctl_set_data[OUS_DET_PROF_BITS*s+:OUS_DET_PROF_BITS];

      // Words of the cycle before. A registered copy stands in for $changed
      // and $stable, which Verilator evaluates wrongly on this slice.
      logic [OUS_DET_PROF_BITS-1:0] data_q;

      always_ff @(posedge clk) data_q <= data;

      // Count stays in range
      a_count_floor :
      assert property (@(posedge clk) disable iff (live !== 1'b1)
          out_sec_done && out_sec_set_use && out_sec_set == s |-> count != '0);

      a_count_ceiling :
      assert property (@(posedge clk) disable iff (live !== 1'b1)
          in_sec_take && !ctl_sec_zero && ctl_sec_set == s &&
          !(out_sec_done && out_sec_set_use && out_sec_set == s) |-> count != COUNT_MAX);

      // A set is loaded only when no sector holds it
      a_load_free :
      assert property (@(posedge clk) disable iff (live !== 1'b1)
          copy_begin && ctl_load_set == s |-> $past(
          count
      ) == '0);

      a_ready_from_copy :
      assert property (@(posedge clk) disable iff (live !== 1'b1) $rose(
          ctl_set_ready[s]
      ) |-> copy_last_seen && $past(
          ctl_load_set
      ) == s);

      a_data_from_copy :
      assert property (@(posedge clk) disable iff (live !== 1'b1) data != data_q |-> $past(
          ctl_copy_run && ctl_load_set == s && !ctl_set_ready[s]
      ));

      // Ready and words hold while sectors use the set
      a_ready_held :
      assert property (@(posedge clk) disable iff (live !== 1'b1)
          count != '0 && ctl_set_ready[s] |=> ctl_set_ready[s] && data == data_q);

      c_set_wait :
      cover property (@(posedge clk) disable iff (live !== 1'b1)
          in_sec_req && !ctl_sec_grant && count != '0);
    end
  endgenerate

  // Interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (live !== 1'b1) irq == $past(
      |(ctl_status & ctl_irq_en)
  ));

  c_copy_apb_wait :
  cover property (@(posedge clk) disable iff (live !== 1'b1)
      ctl_copy_run && apb_psel && apb_penable);
  c_copy_back_to_back :
  cover property (@(posedge clk) disable iff (live !== 1'b1) copy_last ##1 copy_begin);
  c_share :
  cover property (@(posedge clk) disable iff (live !== 1'b1) in_sec_take && ctl_shared);
  c_share_loading :
  cover property (@(posedge clk) disable iff (live !== 1'b1)
      in_sec_take && ctl_shared && ctl_copy_run);

endmodule

bind ous_det_ctl ous_det_ctl_chk u_det_ctl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_paddr       (apb_paddr),
    .apb_pwdata      (apb_pwdata),
    .apb_pstrb       (apb_pstrb),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .irq             (irq),
    .in_sec_req      (in_sec_req),
    .ctl_sec_grant   (ctl_sec_grant),
    .ctl_sec_set     (ctl_sec_set),
    .ctl_sec_zero    (ctl_sec_zero),
    .in_sec_take     (in_sec_take),
    .ctl_set_data    (ctl_set_data),
    .ctl_set_ready   (ctl_set_ready),
    .out_sec_done    (out_sec_done),
    .out_sec_set_use (out_sec_set_use),
    .out_sec_set     (out_sec_set),
    .ctl_table_rd    (ctl_table_rd),
    .ctl_table_we    (ctl_table_we),
    .ctl_load_reading(ctl_load_reading),
    .ctl_shared      (u_prof.ctl_shared),
    .ctl_copy_run    (u_prof.ctl_copy_run),
    .ctl_load_cnt    (u_prof.ctl_load_cnt),
    .ctl_load_set    (u_prof.ctl_load_set),
    .ctl_set_count   (u_prof.ctl_set_count),
    .ctl_status      (u_regs.ctl_status),
    .ctl_irq_en      (u_regs.ctl_irq_en)
);
