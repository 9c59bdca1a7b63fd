// Zone table banks and staging under a running sector
module ous_ctl_stage_chk (
    clk,
    rst_n,
    ctl_sf,
    ctl_zone_stage,
    ctl_ram_en,
    ctl_ram_we,
    ctl_ram_addr,
    ctl_copy_ram_en,
    ctl_copy_run,
    ctl_zone_active
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_AW = $clog2(OUS_ZONE_WORDS);
  localparam integer ZONE_AW = $clog2(OUS_ZONES);
  localparam integer LOCK_W = $clog2(OUS_CAPTURE_LOCK + 1);

  input logic clk;
  // The reset only disables the assertions and clears the trackers
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] ctl_sf;
  input logic [OUS_ZONE_BITS-1:0] ctl_zone_stage;
  input logic ctl_ram_en;
  input logic ctl_ram_we;
  input logic [OUS_ZRAM_AW-1:0] ctl_ram_addr;
  input logic ctl_copy_ram_en;
  input logic ctl_copy_run;
  input logic [OUS_ZONES-1:0] ctl_zone_active;

  wire good_start = ctl_sf[OUS_SF_START] && !ctl_sf[OUS_SF_ZERR];
  wire ended = ctl_sf[OUS_SF_END];
  wire ram_write = ctl_ram_en && ctl_ram_we;
  wire address_bank = ctl_ram_addr[OUS_ZRAM_AW-1];
  wire [ZONE_AW-1:0] address_zone = ctl_ram_addr[WORD_AW+:ZONE_AW];

  // Bank and zone of the last copy read, and of the running sector
  logic source_bank;
  logic [ZONE_AW-1:0] source_zone;
  logic sector_bank;
  logic [ZONE_AW-1:0] sector_zone;
  logic in_sector;

  // Staging at the start beat, the lock left and the open sector
  logic [OUS_ZONE_BITS-1:0] stage_at_start;
  logic [LOCK_W-1:0] lock_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_bank <= 1'b0;
      source_zone <= '0;
      sector_bank <= 1'b0;
      sector_zone <= '0;
      in_sector <= 1'b0;
      stage_at_start <= '0;
      lock_left <= '0;
    end else begin
      if (ctl_copy_ram_en) begin
        source_bank <= address_bank;
        source_zone <= address_zone;
      end
      if (good_start) begin
        sector_bank <= source_bank;
        sector_zone <= source_zone;
        stage_at_start <= ctl_zone_stage;
        lock_left <= LOCK_W'(OUS_CAPTURE_LOCK - 1);
      end else if (lock_left != '0) begin
        lock_left <= lock_left - 1'b1;
      end
      in_sector <= (in_sector || good_start) && !ended;
    end
  end

  wire hits_sector = ram_write && address_bank == sector_bank && address_zone == sector_zone;
  wire window = (in_sector || lock_left != '0) && !good_start;

  // The bus writes the bank a running sector was staged from only once a
  // commit of that zone has made it the shadow bank
  a_sector_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      in_sector && hits_sector |-> ctl_zone_active[sector_zone] != sector_bank);

  // A copy reads one bank whole: no bus write and no commit while it runs
  a_copy_no_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ctl_copy_run |-> !ram_write);

  a_copy_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ctl_copy_run && $past(
      ctl_copy_run
  ) |-> $stable(
      ctl_zone_active
  ));

  // The staging a sector captures stays put under it
  a_stage_steady :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) window |-> ctl_zone_stage == stage_at_start);

  c_commit_in_sector :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      in_sector && ctl_zone_active[sector_zone] != sector_bank);

endmodule

bind ous_ctl ous_ctl_stage_chk u_stage_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_sf         (ctl_sf),
    .ctl_zone_stage (ctl_zone_stage),
    .ctl_ram_en     (ctl_ram_en),
    .ctl_ram_we     (ctl_apb_ram_we),
    .ctl_ram_addr   (ctl_ram_addr),
    .ctl_copy_ram_en(ctl_copy_ram_en),
    .ctl_copy_run   (ctl_copy_run),
    .ctl_zone_active(ctl_zone_active)
);
