// Zone table banks and staging around a running sector
//
// Only the read gate, the sector flags and the staging are connected by
// name. APB, the zone select and the status inputs are left open and
// become free inputs in the proof. The bank checks look at the zone table
// port and ZONE_ACTIVE inside ous_ctl.
module ctl_formal (
    input logic       clk,
    input logic       rd_gate,
    input logic [4:0] pick_word
);

  localparam int SF_START = 0;
  localparam int SF_END = 1;
  localparam int SF_ZERR = 3;
  localparam int LOCK = 40;
  localparam int LOCK_W = 6;
  localparam int WORD_AW = 5;
  localparam int ZONE_AW = 4;
  localparam int ADDR_W = 1 + ZONE_AW + WORD_AW;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  logic [3:0] ctl_sf;
  logic [1023:0] ctl_zone_stage;

  ous_ctl dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_gate       (rd_gate),
      .ctl_sf        (ctl_sf),
      .ctl_zone_stage(ctl_zone_stage)
  );

  // Zone table port and ZONE_ACTIVE
  logic ram_write;
  logic copy_read;
  logic copy_run;
  logic [ADDR_W-1:0] ram_addr;
  logic [15:0] zone_active;

  assign ram_write = dut.u_zone_ram.en && dut.u_zone_ram.we;
  assign ram_addr = dut.u_zone_ram.addr;
  assign copy_read = dut.ctl_copy_ram_en;
  assign copy_run = dut.ctl_copy_run;
  assign zone_active = dut.ctl_zone_active;

  logic write_bank;
  logic [ZONE_AW-1:0] write_zone;

  assign write_bank = ram_addr[ADDR_W-1];
  assign write_zone = ram_addr[WORD_AW+:ZONE_AW];

  // Bank and zone of the last copy read, and of the running sector
  logic good_start;
  logic ended;
  logic source_bank;
  logic [ZONE_AW-1:0] source_zone;
  logic sector_bank;
  logic [ZONE_AW-1:0] sector_zone;
  logic in_sector;

  assign good_start = ctl_sf[SF_START] && !ctl_sf[SF_ZERR];
  assign ended = ctl_sf[SF_END];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_sector <= 1'b0;
    end else begin
      if (copy_read) begin
        source_bank <= ram_addr[ADDR_W-1];
        source_zone <= ram_addr[WORD_AW+:ZONE_AW];
      end
      if (good_start) begin
        sector_bank <= source_bank;
        sector_zone <= source_zone;
      end
      in_sector <= (in_sector || good_start) && !ended;
    end
  end

  // Staging window: from the start beat until the capture lock has run
  // out and the sector has ended. One word of the staging, picked by the
  // solver at the start beat, is compared with its value then.
  logic [WORD_AW-1:0] word;
  logic [31:0] word_at_start;
  logic [31:0] word_now;
  logic [31:0] pick_now;
  logic [LOCK_W-1:0] lock_left;
  logic open;
  logic window;

  always_comb begin
    word_now = '0;
    pick_now = '0;
    for (int k = 0; k < 32; k++) begin
      if (word == k) word_now = ctl_zone_stage[32*k+:32];
      if (pick_word == k) pick_now = ctl_zone_stage[32*k+:32];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_left <= '0;
      open <= 1'b0;
    end else begin
      if (good_start) begin
        lock_left <= LOCK_W'(LOCK - 1);
        word <= pick_word;
        word_at_start <= pick_now;
      end else if (lock_left != 0) begin
        lock_left <= lock_left - 1'b1;
      end
      open <= (open || good_start) && !ended;
    end
  end

  assign window = open || (lock_left != 0);

  // Sequencer state, for the auxiliary invariants only
  logic [LOCK_W-1:0] seq_lock;
  logic seq_open;
  logic seq_gate_q;
  logic seq_copy_run;
  logic [WORD_AW:0] seq_copy_count;

  assign seq_lock = dut.u_seq.ctl_lock_cnt;
  assign seq_open = dut.u_seq.ctl_open;
  assign seq_gate_q = dut.u_seq.ctl_gate_q;
  assign seq_copy_run = dut.u_seq.ctl_copy_run;
  assign seq_copy_count = dut.u_seq.ctl_copy_cnt;

  logic ready_q;
  logic copy_run_q;
  logic [15:0] zone_active_q;

  always_ff @(posedge clk) begin
    ready_q <= rst_n;
    copy_run_q <= copy_run;
    zone_active_q <= zone_active;
  end

  always_comb begin
    if (rst_n) begin
`ifdef CTL_BANK
      // The bus writes the bank a running sector was staged from only once
      // a commit of that zone has made it the shadow bank
      if (in_sector && ram_write && write_bank == sector_bank && write_zone == sector_zone) begin
        assert (zone_active[sector_zone] != sector_bank);
      end
      // A copy reads one bank whole: no bus write and no commit while it runs
      assert (!(copy_run && ram_write));
      if (ready_q && copy_run_q && copy_run) assert (zone_active == zone_active_q);
`endif
`ifdef CTL_STAGE
      // The staging a sector captures stays put under it
      if (window && !good_start) assert (word_now == word_at_start);

      // Auxiliary invariants for the induction, on the sequencer's own
      // lock, gate and copy state. The lock counts with our window, and no
      // copy runs while the lock is on or the sector is open there.
      if (good_start) assert (seq_lock == LOCK_W'(LOCK));
      else assert (seq_lock == lock_left);
      if (seq_lock != 0 || seq_open) assert (!seq_copy_run);
      if (open && !good_start) assert (seq_open || ended);
      if (seq_open) assert (seq_gate_q);
      if (open && ended && !seq_open) assert (!seq_copy_run || seq_copy_count == 0);
`endif
    end
  end

endmodule
