// Profile RAM, the two active sets and their loader.
// Each profile has two banks in four one-port RAMs, word w in RAM w mod 4, and
// APB reaches only the shadow bank. When a sector's first beat needs a copy,
// the loader reads the live bank four words a cycle into the set that the
// previous sector did not use, once no sector in flight holds that set. We
// count the sectors of each set from their first beat to their TLAST beat at
// the output FIFO, and a commit marks a set stale so the next sector copies.
module ous_det_prof (
    clk,
    rst_n,
    ctl_commit_valid,
    ctl_commit_prof,
    ctl_inval_mask,
    ctl_table_rd,
    ctl_table_we,
    ctl_table_addr,
    ctl_table_wdata,
    ctl_table_rdata,
    ctl_prof_active_next,
    ctl_prof_valid_next,
    ctl_copy_run_next,
    ctl_load_reading,
    ctl_load_done,
    ctl_set_status,
    in_sec_req,
    in_sec_prof,
    ctl_sec_grant,
    ctl_sec_set,
    ctl_sec_zero,
    in_sec_take,
    ctl_set_data,
    ctl_set_ready,
    out_sec_done,
    out_sec_set_use,
    out_sec_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_AW = $clog2(OUS_DET_PROF_STRIDE_WORDS);
  localparam integer RAM_SEL_W = $clog2(OUS_DET_PRAM_BANKS);
  localparam integer ROW_AW = WORD_AW - RAM_SEL_W;
  localparam integer TABLE_AW = OUS_DET_PROF_W + WORD_AW;
  localparam integer SET_W = $clog2(OUS_DET_SETS);
  localparam integer SS_STRIDE = 16;
  localparam integer LOAD_ROWS = (OUS_DET_PROF_WORDS + OUS_DET_PRAM_BANKS - 1) / OUS_DET_PRAM_BANKS;
  localparam integer LOAD_CNT_W = $clog2(OUS_DET_LOAD_CYCLES);
  localparam integer UNIT = 1;
  localparam integer LOAD_LAST_CYCLE = OUS_DET_LOAD_CYCLES - 1;
  localparam [LOAD_CNT_W-1:0] LOAD_ONE = UNIT[LOAD_CNT_W-1:0];
  localparam [LOAD_CNT_W-1:0] LOAD_LAST = LOAD_LAST_CYCLE[LOAD_CNT_W-1:0];
  localparam [LOAD_CNT_W-1:0] LOAD_READS = LOAD_ROWS[LOAD_CNT_W-1:0];
  localparam [OUS_DET_SET_CNT_W-1:0] COUNT_ONE = UNIT[OUS_DET_SET_CNT_W-1:0];
  localparam [OUS_DET_PROFILES-1:0] PROF_ONE = UNIT[OUS_DET_PROFILES-1:0];
  localparam [OUS_DET_SETS-1:0] SET_ONE = UNIT[OUS_DET_SETS-1:0];
  localparam [OUS_DET_SETS-1:0] SET_NONE = {OUS_DET_SETS{1'b0}};
  localparam integer ROW_HITS = 1 << ROW_AW;
  localparam [ROW_HITS-1:0] ROW_ONE = UNIT[ROW_HITS-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_commit_valid;
  input wire [OUS_DET_PROF_W-1:0] ctl_commit_prof;
  input wire [OUS_DET_PROFILES-1:0] ctl_inval_mask;
  input wire ctl_table_rd;
  input wire ctl_table_we;
  input wire [TABLE_AW-1:0] ctl_table_addr;
  input wire [31:0] ctl_table_wdata;
  output wire [31:0] ctl_table_rdata;
  output wire [OUS_DET_PROFILES-1:0] ctl_prof_active_next;
  output wire [OUS_DET_PROFILES-1:0] ctl_prof_valid_next;
  output wire ctl_copy_run_next;
  output wire ctl_load_reading;
  output reg ctl_load_done;
  output reg [31:0] ctl_set_status;
  input wire in_sec_req;
  input wire [OUS_DET_PROF_W-1:0] in_sec_prof;
  output wire ctl_sec_grant;
  output wire [SET_W-1:0] ctl_sec_set;
  output wire ctl_sec_zero;
  input wire in_sec_take;
  output reg [OUS_DET_SETS*OUS_DET_PROF_BITS-1:0] ctl_set_data;
  output wire [OUS_DET_SETS-1:0] ctl_set_ready;
  input wire out_sec_done;
  input wire out_sec_set_use;
  input wire [SET_W-1:0] out_sec_set;

  integer i;
  integer w;

  reg [OUS_DET_PROFILES-1:0] ctl_prof_active;
  reg [OUS_DET_PROFILES-1:0] ctl_prof_valid;

  // Set state
  reg [OUS_DET_SETS*OUS_DET_PROF_W-1:0] ctl_set_prof;
  reg [OUS_DET_SETS-1:0] ctl_set_stale;
  reg [OUS_DET_SETS-1:0] ctl_set_loaded;
  reg [OUS_DET_SETS-1:0] ctl_set_loading;
  reg [OUS_DET_SETS*OUS_DET_SET_CNT_W-1:0] ctl_set_count;
  reg [SET_W-1:0] ctl_last_set;

  // Loader state
  reg ctl_copy_run;
  reg [LOAD_CNT_W-1:0] ctl_load_cnt;
  reg [SET_W-1:0] ctl_load_set;
  reg [OUS_DET_PROF_W-1:0] ctl_load_prof;
  reg [RAM_SEL_W-1:0] ctl_table_sel_q;

  // Bank flips and valid bits
  wire [OUS_DET_PROFILES-1:0] ctl_commit_mask = ctl_commit_valid ?
      (PROF_ONE << ctl_commit_prof) : {OUS_DET_PROFILES{1'b0}};

  assign ctl_prof_active_next = ctl_prof_active ^ ctl_commit_mask;
  assign ctl_prof_valid_next  = (ctl_prof_valid & ~ctl_inval_mask) | ctl_commit_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_prof_active <= {OUS_DET_PROFILES{1'b0}};
      ctl_prof_valid  <= {OUS_DET_PROFILES{1'b0}};
    end else begin
      ctl_prof_active <= ctl_prof_active_next;
      ctl_prof_valid  <= ctl_prof_valid_next;
    end
  end

  // Set choice for the request at the skid head
  reg [OUS_DET_SETS-1:0] ctl_share;
  reg [OUS_DET_SETS-1:0] ctl_set_free;

  always @(*) begin
    for (i = 0; i < OUS_DET_SETS; i = i + 1) begin
      ctl_share[i] = (ctl_set_loaded[i] || ctl_set_loading[i]) && !ctl_set_stale[i] &&
          (ctl_set_prof[OUS_DET_PROF_W*i+:OUS_DET_PROF_W] == in_sec_prof);
      ctl_set_free[i] = ctl_set_count[OUS_DET_SET_CNT_W*i+:OUS_DET_SET_CNT_W] ==
          {OUS_DET_SET_CNT_W{1'b0}};
    end
  end

  wire ctl_copy_last = ctl_copy_run && (ctl_load_cnt == LOAD_LAST);
  wire ctl_shared = |ctl_share;
  wire [SET_W-1:0] ctl_target = ~ctl_last_set;
  wire ctl_loader_free = !ctl_copy_run || ctl_copy_last;
  wire ctl_target_free = ctl_set_free[ctl_target] && ctl_loader_free;
  wire ctl_copy_start_next = in_sec_take && !ctl_sec_zero && !ctl_shared;

  assign ctl_sec_zero  = !ctl_prof_valid[in_sec_prof];
  assign ctl_sec_set   = ctl_shared ? ctl_share[1] : ctl_target;
  assign ctl_sec_grant = in_sec_req && (ctl_sec_zero || ctl_shared || ctl_target_free);

  // Sector counts and set bookkeeping
  wire ctl_take_set = in_sec_take && !ctl_sec_zero;
  wire ctl_drop_set = out_sec_done && out_sec_set_use;
  wire [OUS_DET_SETS-1:0] ctl_take_hit = ctl_take_set ? (SET_ONE << ctl_sec_set) : SET_NONE;
  wire [OUS_DET_SETS-1:0] ctl_drop_hit = ctl_drop_set ? (SET_ONE << out_sec_set) : SET_NONE;
  wire [OUS_DET_SETS-1:0] ctl_start_hit = ctl_copy_start_next ? (SET_ONE << ctl_target) : SET_NONE;
  wire [OUS_DET_SETS-1:0] ctl_end_hit = ctl_copy_last ? (SET_ONE << ctl_load_set) : SET_NONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_set_prof    <= {(OUS_DET_SETS * OUS_DET_PROF_W) {1'b0}};
      ctl_set_stale   <= SET_NONE;
      ctl_set_loaded  <= SET_NONE;
      ctl_set_loading <= SET_NONE;
      ctl_set_count   <= {(OUS_DET_SETS * OUS_DET_SET_CNT_W) {1'b0}};
      ctl_last_set    <= {SET_W{1'b1}};
    end else begin
      for (i = 0; i < OUS_DET_SETS; i = i + 1) begin
        if (ctl_commit_valid &&
            ctl_set_prof[OUS_DET_PROF_W*i+:OUS_DET_PROF_W] == ctl_commit_prof) begin
          ctl_set_stale[i] <= 1'b1;
        end

        if (ctl_end_hit[i]) begin
          ctl_set_loaded[i]  <= 1'b1;
          ctl_set_loading[i] <= 1'b0;
        end

        // A copy that starts next cycle reads the bank of a commit made now,
        // so the set is fresh whatever the commit named.
        if (ctl_start_hit[i]) begin
          ctl_set_prof[OUS_DET_PROF_W*i+:OUS_DET_PROF_W] <= in_sec_prof;
          ctl_set_stale[i]                               <= 1'b0;
          ctl_set_loaded[i]                              <= 1'b0;
          ctl_set_loading[i]                             <= 1'b1;
        end

        if (ctl_take_hit[i] && !ctl_drop_hit[i]) begin
          ctl_set_count[OUS_DET_SET_CNT_W*i+:OUS_DET_SET_CNT_W] <=
              ctl_set_count[OUS_DET_SET_CNT_W*i+:OUS_DET_SET_CNT_W] + COUNT_ONE;
        end else if (!ctl_take_hit[i] && ctl_drop_hit[i]) begin
          ctl_set_count[OUS_DET_SET_CNT_W*i+:OUS_DET_SET_CNT_W] <=
              ctl_set_count[OUS_DET_SET_CNT_W*i+:OUS_DET_SET_CNT_W] - COUNT_ONE;
        end
      end

      if (ctl_take_set) begin
        ctl_last_set <= ctl_sec_set;
      end
    end
  end

  assign ctl_set_ready = ctl_set_loaded;

  // SET_STATUS as the sets stand in this cycle
  always @(*) begin
    ctl_set_status = 32'h0;
    for (i = 0; i < OUS_DET_SETS; i = i + 1) begin
      ctl_set_status[SS_STRIDE*i+OUS_DET_SS_PROF_LSB+:OUS_DET_PROF_W] =
          ctl_set_prof[OUS_DET_PROF_W*i+:OUS_DET_PROF_W];
      ctl_set_status[SS_STRIDE*i+OUS_DET_SS_LOADED] = ctl_set_loaded[i];
      ctl_set_status[SS_STRIDE*i+OUS_DET_SS_LOADING] = ctl_set_loading[i];
      ctl_set_status[SS_STRIDE*i+OUS_DET_SS_COUNT_LSB+:OUS_DET_SET_CNT_W] =
          ctl_set_count[OUS_DET_SET_CNT_W*i+:OUS_DET_SET_CNT_W];
    end
  end

  // Loader, one row of four words a cycle
  assign ctl_copy_run_next = ctl_copy_start_next || (ctl_copy_run && !ctl_copy_last);
  assign ctl_load_reading  = ctl_copy_run && (ctl_load_cnt < LOAD_READS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_copy_run  <= 1'b0;
      ctl_load_cnt  <= {LOAD_CNT_W{1'b0}};
      ctl_load_set  <= {SET_W{1'b0}};
      ctl_load_prof <= {OUS_DET_PROF_W{1'b0}};
      ctl_load_done <= 1'b0;
    end else begin
      ctl_copy_run  <= ctl_copy_run_next;
      ctl_load_done <= ctl_copy_last;

      if (ctl_copy_start_next) begin
        ctl_load_set  <= ctl_target;
        ctl_load_prof <= in_sec_prof;
      end

      if (ctl_copy_run && !ctl_copy_last) begin
        ctl_load_cnt <= ctl_load_cnt + LOAD_ONE;
      end else begin
        ctl_load_cnt <= {LOAD_CNT_W{1'b0}};
      end
    end
  end

  // Profile RAM, loader reads the live bank and APB the shadow bank
  wire [ROW_AW-1:0] ctl_load_row = ctl_load_cnt[ROW_AW-1:0];
  wire [OUS_DET_PROF_W-1:0] ctl_table_prof = ctl_table_addr[WORD_AW+:OUS_DET_PROF_W];
  wire [ROW_AW-1:0] ctl_table_row = ctl_table_addr[RAM_SEL_W+:ROW_AW];
  wire [RAM_SEL_W-1:0] ctl_table_sel = ctl_table_addr[RAM_SEL_W-1:0];
  wire [OUS_DET_PRAM_AW-1:0] ctl_load_addr = {
    ctl_prof_active[ctl_load_prof], ctl_load_prof, ctl_load_row
  };
  wire [OUS_DET_PRAM_AW-1:0] ctl_apb_addr = {
    !ctl_prof_active[ctl_table_prof], ctl_table_prof, ctl_table_row
  };
  wire [OUS_DET_PRAM_BANKS*32-1:0] ctl_ram_rdata;

  genvar r;
  generate
    for (r = 0; r < OUS_DET_PRAM_BANKS; r = r + 1) begin : g_ram
      localparam integer LAST_ROW_INT = (OUS_DET_PROF_WORDS - 1 - r) / OUS_DET_PRAM_BANKS;
      localparam [ROW_AW:0] LAST_ROW = LAST_ROW_INT[ROW_AW:0];

      // The last row holds fewer than four words, so the RAMs past them
      // stay idle in its read.
      wire ctl_load_en = ctl_load_reading && ({1'b0, ctl_load_row} <= LAST_ROW);
      wire ctl_apb_hit = ctl_table_sel == r;
      wire ctl_ram_en = ctl_load_en || (ctl_apb_hit && (ctl_table_rd || ctl_table_we));

      ous_ram_1p #(
          .WIDTH (32),
          .DEPTH (OUS_DET_PRAM_DEPTH),
          .ADDR_W(OUS_DET_PRAM_AW)
      ) u_ram (
          .clk  (clk),
          .en   (ctl_ram_en),
          .we   (ctl_apb_hit && ctl_table_we),
          .addr (ctl_load_reading ? ctl_load_addr : ctl_apb_addr),
          .wdata(ctl_table_wdata),
          .rdata(ctl_ram_rdata[32*r+:32])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_table_sel_q <= {RAM_SEL_W{1'b0}};
    end else if (ctl_table_rd) begin
      ctl_table_sel_q <= ctl_table_sel;
    end
  end

  assign ctl_table_rdata = ctl_ram_rdata[32*ctl_table_sel_q+:32];

  // Set words, each written one cycle after its row is read
  wire ctl_load_write = ctl_copy_run && (ctl_load_cnt != {LOAD_CNT_W{1'b0}});
  wire [ROW_AW-1:0] ctl_write_row = ctl_load_row - 1'b1;
  wire [ROW_HITS-1:0] ctl_row_hit = ROW_ONE << ctl_write_row;
  wire [OUS_DET_SETS-1:0] ctl_load_hit = SET_ONE << ctl_load_set;

  always @(posedge clk) begin
    if (ctl_load_write) begin
      for (i = 0; i < OUS_DET_SETS; i = i + 1) begin
        for (w = 0; w < OUS_DET_PROF_WORDS; w = w + 1) begin
          if (ctl_load_hit[i] && ctl_row_hit[w/OUS_DET_PRAM_BANKS]) begin
            ctl_set_data[OUS_DET_PROF_BITS*i+32*w+:32] <=
                ctl_ram_rdata[32*(w%OUS_DET_PRAM_BANKS)+:32];
          end
        end
      end
    end
  end

endmodule
