// APB register block

module apl_regs #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048,
    parameter integer STASH_EN = 1,
    parameter integer ECC_EN = 1,
    parameter integer QUOTA_EN = 1,
    parameter integer AMO_EN = 1
) (
    clk,
    rst_async_n,
    rst_meta_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    cfg_hart_part_o,
    cfg_quota_o,
    rp_err_valid_i,
    rp_err_i,
    rp_cnt_evt_i,
    rg_inj_dir_o,
    rg_inj_data_o,
    rg_inj_req_o,
    tp_fence_valid_i,
    tp_fence_set_i,
    tp_fence_way_i,
    rg_fence_clear_o,
    rg_fence_clear_index_o,
    mem_pz_valid_i,
    mem_pz_line_i,
    rg_pz_clear_o,
    rg_pz_clear_index_o,
    rg_flush_start_o,
    rg_flush_flush_o,
    rg_flush_by_part_o,
    rg_flush_part_o,
    rg_flush_ways_o,
    mt_flush_busy_i,
    mt_flush_done_i,
    irq_o
);

  `include "apl_cfg.vh"
  `include "apl_regs.vh"

  localparam integer APB_STRB_W = APB_DATA_W / 8;
  localparam integer APB_PROT_W = 3;
  localparam integer SET_W = $clog2(SETS);
  localparam integer SLICE_IDX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam integer CNT_W = 32;
  localparam integer OCC_W = $clog2(SETS * NUM_WAYS + 1);
  localparam integer COUNT_W = 16;
  localparam [4:0] SLICE_LIMIT = NUM_SLICES[4:0];

  input wire clk;
  input wire rst_async_n;
  input wire rst_meta_n;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [APB_STRB_W-1:0] s_apb_pstrb;
  // Protection attributes do not change any access
  input wire [APB_PROT_W-1:0] s_apb_pprot;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // Configuration to every slice
  output wire [NUM_HARTS*PART_W-1:0] cfg_hart_part_o;
  output wire [NUM_PARTS*TRK_W-1:0] cfg_quota_o;

  // Reports from the slices
  input wire [NUM_SLICES-1:0] rp_err_valid_i;
  input wire [NUM_SLICES*ERR_REC_W-1:0] rp_err_i;
  input wire [NUM_SLICES*CNT_EVT_W-1:0] rp_cnt_evt_i;

  // Error injection, one pulse to one slice
  output reg [NUM_SLICES-1:0] rg_inj_dir_o;
  output reg [NUM_SLICES-1:0] rg_inj_data_o;
  output reg [INJ_REQ_W-1:0] rg_inj_req_o;

  // Fence tables
  input wire [NUM_SLICES*NUM_FENCE-1:0] tp_fence_valid_i;
  input wire [NUM_SLICES*NUM_FENCE*SET_W-1:0] tp_fence_set_i;
  input wire [NUM_SLICES*NUM_FENCE*WAY_W-1:0] tp_fence_way_i;
  output reg [NUM_SLICES-1:0] rg_fence_clear_o;
  output reg [FENCE_IDX_W-1:0] rg_fence_clear_index_o;

  // Poisoned-line tables
  input wire [NUM_SLICES*NUM_POISON-1:0] mem_pz_valid_i;
  input wire [NUM_SLICES*NUM_POISON*LINE_W-1:0] mem_pz_line_i;
  output reg [NUM_SLICES-1:0] rg_pz_clear_o;
  output reg [POISON_IDX_W-1:0] rg_pz_clear_index_o;

  // Partition flush walks
  output reg [NUM_SLICES-1:0] rg_flush_start_o;
  output wire [NUM_SLICES-1:0] rg_flush_flush_o;
  output wire [NUM_SLICES-1:0] rg_flush_by_part_o;
  output wire [NUM_SLICES*PART_W-1:0] rg_flush_part_o;
  output wire [NUM_SLICES*NUM_WAYS-1:0] rg_flush_ways_o;
  input wire [NUM_SLICES-1:0] mt_flush_busy_i;
  input wire [NUM_SLICES-1:0] mt_flush_done_i;

  output wire irq_o;

  // Release this unit's reset
  wire rst_n;

  apl_rst_release u_rst_release (
      .clk(clk),
      .rst_n_i(rst_async_n),
      .rst_meta_n_i(rst_meta_n),
      .rst_n_o(rst_n)
  );

  // Register addresses
  localparam [APB_ADDR_W-1:0] RG_ADDR_ID = 16'h0000;
  localparam [APB_ADDR_W-1:0] RG_ADDR_VERSION = 16'h0004;
  localparam [APB_ADDR_W-1:0] RG_ADDR_CONFIG0 = 16'h0008;
  localparam [APB_ADDR_W-1:0] RG_ADDR_CONFIG1 = 16'h000C;
  localparam [APB_ADDR_W-1:0] RG_ADDR_OPTIONS = 16'h0010;
  localparam [APB_ADDR_W-1:0] RG_ADDR_HART_PART = 16'h0100;
  localparam [APB_ADDR_W-1:0] RG_ADDR_QUOTA = 16'h0200;
  localparam [APB_ADDR_W-1:0] RG_ADDR_IRQ_STATUS = 16'h0300;
  localparam [APB_ADDR_W-1:0] RG_ADDR_IRQ_ENABLE = 16'h0304;
  localparam [APB_ADDR_W-1:0] RG_ADDR_INJ_CTRL = 16'h0800;
  localparam [APB_ADDR_W-1:0] RG_ADDR_INJ_BITS = 16'h0804;
  localparam [APB_ADDR_W-1:0] RG_ADDR_INJ_WAYS = 16'h0808;
  localparam [APB_ADDR_W-1:0] RG_ADDR_INJ_BIT2 = 16'h080C;

  // Per-slice block ranges, matched by the address bits above each block. The bits below
  // a block select the slice and the register.
  localparam [5:0] RG_ERR_RANGE = 6'h01;
  localparam [7:0] RG_FENCE_RANGE = 8'h09;
  localparam [7:0] RG_FLUSH_RANGE = 8'h0A;
  localparam [3:0] RG_CNT_RANGE = 4'h1;
  localparam [4:0] RG_POISON_FIRST = 5'h16;
  localparam [4:0] RG_POISON_LAST = 5'h1D;

  // Word index of each register within its block
  localparam [4:0] RG_ERR_STATUS = 5'd0;
  localparam [4:0] RG_ERR_COUNT = 5'd1;
  localparam [4:0] RG_ERR_LOC = 5'd2;
  localparam [4:0] RG_ERR_ADDR_LO = 5'd3;
  localparam [4:0] RG_ERR_ADDR_HI = 5'd4;
  localparam [4:0] RG_ERR_SYNDROME = 5'd5;
  localparam [4:0] RG_ERR_CLEAR = 5'd6;
  localparam [2:0] RG_FENCE_VALID = 3'd0;
  localparam [2:0] RG_FENCE_CLEAR = 3'd1;
  localparam [2:0] RG_FLUSH_CTRL = 3'd0;
  localparam [2:0] RG_FLUSH_STATUS = 3'd1;
  localparam [4:0] RG_POISON_VALID = 5'd0;
  localparam [4:0] RG_POISON_CLEAR = 5'd1;
  localparam [3:0] RG_CNT_HIT = 4'd0;
  localparam [3:0] RG_CNT_MISS = 4'd1;
  localparam [3:0] RG_CNT_OCC = 4'd2;

  // Register arrays, indexed by word address bits above the byte offset
  localparam integer RG_BYTE_W = 2;
  localparam integer HARTS_PER_REG = 8;
  localparam integer HART_FIELD_W = 4;
  localparam integer HART_PART_IDX_W = 2;
  localparam integer QUOTA_IDX_W = 3;

  // Field positions
  localparam integer ERR_KIND_POS = 4;
  localparam integer ERR_WAY_POS = 16;
  localparam integer ERR_HART_POS = 20;
  localparam integer ERR_TRK_POS = 25;
  localparam integer ADDR_HI_W = ADDR_W - APB_DATA_W;
  localparam integer INJ_TARGET_POS = 4;
  localparam integer INJ_TWO_POS = 5;
  localparam integer INJ_THREE_POS = 6;
  localparam integer INJ_WAY_POS = 8;
  localparam integer INJ_ARM_POS = 16;
  localparam integer INJ_BIT1_POS = 16;
  localparam integer ENTRY_WAY_POS = 16;
  localparam integer ENTRY_VALID_POS = 31;
  localparam integer CLEAR_POS = 31;
  localparam integer FLUSH_PART_POS = 16;
  localparam integer FLUSH_BY_PART_POS = 20;
  localparam integer FLUSH_FLUSH_POS = 21;
  localparam integer FLUSH_START_POS = 31;

  // Fixed values
  localparam [APB_DATA_W-1:0] RG_ID_VALUE = 32'h41504C4C;
  localparam [APB_DATA_W-1:0] RG_VERSION_VALUE = 32'h00010000;
  localparam [7:0] CFG_SLICES = NUM_SLICES[7:0];
  localparam [7:0] CFG_WAYS = NUM_WAYS[7:0];
  localparam [7:0] CFG_TRACKERS = NUM_TRK[7:0];
  localparam [7:0] CFG_WBB = NUM_WBB[7:0];
  localparam [15:0] CFG_SETS = SETS[15:0];
  localparam [7:0] CFG_HARTS = NUM_HARTS[7:0];
  localparam [7:0] CFG_PARTS = NUM_PARTS[7:0];
  localparam [APB_DATA_W-1:0] RG_CONFIG0_VALUE = {CFG_WBB, CFG_TRACKERS, CFG_WAYS, CFG_SLICES};
  localparam [APB_DATA_W-1:0] RG_CONFIG1_VALUE = {CFG_PARTS, CFG_HARTS, CFG_SETS};
  localparam [APB_DATA_W-1:0] RG_OPTIONS_VALUE = {
    28'd0, AMO_EN != 0, QUOTA_EN != 0, ECC_EN != 0, STASH_EN != 0
  };

  localparam [TRK_W-1:0] QUOTA_RESET = NUM_TRK[TRK_W-1:0];
  localparam [APB_DATA_W-1:0] QUOTA_MIN = 1;
  localparam [APB_DATA_W-1:0] QUOTA_MAX = NUM_TRK;

  // Writable fields
  localparam [APB_DATA_W-1:0] INJ_CTRL_MASK = 32'h00000F77;
  localparam [APB_DATA_W-1:0] INJ_BITS_MASK = 32'h01FF01FF;
  localparam [APB_DATA_W-1:0] INJ_WAYS_MASK = 32'h0000FFFF;
  localparam [APB_DATA_W-1:0] INJ_BIT2_MASK = 32'h000001FF;
  localparam [APB_DATA_W-1:0] FLUSH_CTRL_MASK = 32'h0037FFFF;

  reg rg_ready_q;
  reg rg_slverr_q;
  reg [APB_DATA_W-1:0] rg_prdata_q;
  reg [NUM_HARTS*PART_W-1:0] rg_hart_part_q;
  reg [NUM_PARTS*TRK_W-1:0] rg_quota_q;
  reg [NUM_SLICES-1:0] rg_irq_enable_q;
  reg rg_irq_q;
  reg [APB_DATA_W-1:0] rg_inj_ctrl_q;
  reg [APB_DATA_W-1:0] rg_inj_bits_q;
  reg [APB_DATA_W-1:0] rg_inj_ways_q;
  reg [APB_DATA_W-1:0] rg_inj_bit2_q;
  reg [NUM_SLICES*APB_DATA_W-1:0] rg_flush_ctrl_q;
  reg [NUM_SLICES-1:0] rg_flush_busy_q;
  reg [NUM_SLICES-1:0] rg_flush_done_q;
  wire [NUM_SLICES-1:0] rg_flush_busy;

  wire rg_capture;
  wire rg_complete;
  wire rg_write_commit;
  wire rg_aligned;
  wire rg_hit_hart_part;
  wire rg_hit_quota;
  wire [HART_PART_IDX_W-1:0] rg_hart_part_idx;
  wire [QUOTA_IDX_W-1:0] rg_quota_idx;
  wire [APB_DATA_W-1:0] rg_strb_mask;
  reg [APB_DATA_W-1:0] rg_hart_part_word;
  wire [APB_DATA_W-1:0] rg_quota_word;
  wire [APB_DATA_W-1:0] rg_hart_part_merged;
  wire [APB_DATA_W-1:0] rg_quota_merged;
  wire rg_quota_legal;
  reg rg_read_ok;
  reg rg_write_ok;
  reg [APB_DATA_W-1:0] rg_read_data;
  integer k;

  // Per-slice block decode
  wire rg_in_err;
  wire rg_in_fence;
  wire rg_in_flush;
  wire rg_in_poison;
  wire rg_in_cnt;
  wire [SLICE_IDX_W-1:0] rg_err_slice;
  wire [SLICE_IDX_W-1:0] rg_fence_slice;
  wire [SLICE_IDX_W-1:0] rg_flush_slice;
  wire [SLICE_IDX_W-1:0] rg_poison_slice;
  wire [SLICE_IDX_W-1:0] rg_cnt_slice;
  wire rg_err_slice_ok;
  wire rg_fence_slice_ok;
  wire rg_flush_slice_ok;
  wire rg_poison_slice_ok;
  wire rg_cnt_slice_ok;
  wire [4:0] rg_err_word;
  wire [2:0] rg_fence_word;
  wire [2:0] rg_flush_word;
  wire [4:0] rg_poison_word;
  wire [4:0] rg_poison_block;
  wire [2:0] rg_poison_entry;
  wire [PART_W-1:0] rg_cnt_part;
  wire [3:0] rg_cnt_word;
  wire [FENCE_IDX_W-1:0] rg_fence_entry;
  wire [SLICE_IDX_W+FENCE_IDX_W-1:0] rg_fence_index;
  wire [SLICE_IDX_W+POISON_IDX_W-1:0] rg_poison_index;
  wire [SLICE_IDX_W+PART_W-1:0] rg_cnt_index;

  // Slice state seen by the registers
  wire [NUM_SLICES-1:0] rg_log_valid;
  wire [NUM_SLICES*ERR_REC_W-1:0] rg_log_rec;
  wire [NUM_SLICES*COUNT_W-1:0] rg_log_count;
  wire [NUM_SLICES*NUM_PARTS*CNT_W-1:0] rg_hit;
  wire [NUM_SLICES*NUM_PARTS*CNT_W-1:0] rg_miss;
  wire [NUM_SLICES*NUM_PARTS*OCC_W-1:0] rg_occ;
  reg [NUM_SLICES-1:0] rg_log_clear;
  reg [NUM_SLICES*NUM_PARTS-1:0] rg_write_hit;
  reg [NUM_SLICES*NUM_PARTS-1:0] rg_write_miss;

  // Selected words
  // The count of reports that shared the first one's cycle is already in ERR_COUNT
  wire [ERR_REC_W-1:0] rg_sel_rec;
  wire [APB_DATA_W-1:0] rg_w_merged;
  wire [APB_DATA_W-1:0] rg_sel_flush_ctrl;
  wire [LINE_W-1:0] rg_sel_pz_line;
  wire [ADDR_W-1:0] rg_sel_pz_addr;
  wire [ADDR_W-1:0] rg_sel_err_addr;
  wire [LINE_W-1:0] rg_sel_err_line;
  wire [SET_W-1:0] rg_sel_fence_set;
  wire [WAY_W-1:0] rg_sel_fence_way;
  wire rg_sel_fence_valid;
  wire rg_sel_pz_valid;
  wire [NUM_FENCE-1:0] rg_fence_going;
  wire [NUM_POISON-1:0] rg_pz_going;
  wire [APB_DATA_W-1:0] rg_inj_ctrl_merged;
  wire [APB_DATA_W-1:0] rg_inj_bits_merged;
  wire [APB_DATA_W-1:0] rg_inj_ways_merged;
  wire [APB_DATA_W-1:0] rg_inj_bit2_merged;
  wire [NUM_WAYS-1:0] rg_inj_ways;
  wire [APB_DATA_W-1:0] rg_flush_ctrl_merged;
  wire [NUM_SLICES-1:0] rg_irq_enable_merged;
  wire [APB_DATA_W-1:0] rg_cnt_merged;
  wire rg_inj_arm;
  wire [SLICE_IDX_W-1:0] rg_inj_slice;
  wire rg_inj_slice_ok;

  // Decode the address
  assign rg_aligned = (s_apb_paddr[RG_BYTE_W-1:0] == {RG_BYTE_W{1'b0}});
  assign rg_hit_hart_part = rg_aligned &&
      (s_apb_paddr[APB_ADDR_W-1:RG_BYTE_W+HART_PART_IDX_W] ==
       RG_ADDR_HART_PART[APB_ADDR_W-1:RG_BYTE_W+HART_PART_IDX_W]);
  assign rg_hit_quota = rg_aligned &&
      (s_apb_paddr[APB_ADDR_W-1:RG_BYTE_W+QUOTA_IDX_W] ==
       RG_ADDR_QUOTA[APB_ADDR_W-1:RG_BYTE_W+QUOTA_IDX_W]);
  assign rg_hart_part_idx = s_apb_paddr[RG_BYTE_W+:HART_PART_IDX_W];
  assign rg_quota_idx = s_apb_paddr[RG_BYTE_W+:QUOTA_IDX_W];

  // Decode the per-slice blocks
  assign rg_in_err = rg_aligned && (s_apb_paddr[15:10] == RG_ERR_RANGE);
  assign rg_err_slice = s_apb_paddr[7+:SLICE_IDX_W];
  assign rg_err_slice_ok = ({2'b00, s_apb_paddr[9:7]} < SLICE_LIMIT);
  assign rg_err_word = s_apb_paddr[6:2];

  assign rg_in_fence = rg_aligned && (s_apb_paddr[15:8] == RG_FENCE_RANGE);
  assign rg_fence_slice = s_apb_paddr[5+:SLICE_IDX_W];
  assign rg_fence_slice_ok = ({2'b00, s_apb_paddr[7:5]} < SLICE_LIMIT);
  assign rg_fence_word = s_apb_paddr[4:2];
  assign rg_fence_entry = s_apb_paddr[2+:FENCE_IDX_W];

  assign rg_in_flush = rg_aligned && (s_apb_paddr[15:8] == RG_FLUSH_RANGE);
  assign rg_flush_slice = s_apb_paddr[5+:SLICE_IDX_W];
  assign rg_flush_slice_ok = ({2'b00, s_apb_paddr[7:5]} < SLICE_LIMIT);
  assign rg_flush_word = s_apb_paddr[4:2];

  // The poisoned-line range starts at 0x0B00, so its slice is an offset from there
  assign rg_poison_block = s_apb_paddr[11:7] - RG_POISON_FIRST;
  assign rg_in_poison = rg_aligned && (s_apb_paddr[15:12] == 4'h0) &&
      (s_apb_paddr[11:7] >= RG_POISON_FIRST) && (s_apb_paddr[11:7] <= RG_POISON_LAST);
  assign rg_poison_slice = rg_poison_block[SLICE_IDX_W-1:0];
  assign rg_poison_slice_ok = (rg_poison_block < SLICE_LIMIT);
  assign rg_poison_word = s_apb_paddr[6:2];
  assign rg_poison_entry = s_apb_paddr[5:3];

  assign rg_in_cnt = rg_aligned && (s_apb_paddr[15:12] == RG_CNT_RANGE);
  assign rg_cnt_slice = s_apb_paddr[9+:SLICE_IDX_W];
  assign rg_cnt_slice_ok = ({2'b00, s_apb_paddr[11:9]} < SLICE_LIMIT);
  assign rg_cnt_part = s_apb_paddr[8:6];
  assign rg_cnt_word = s_apb_paddr[5:2];

  // Tables and counters are indexed by slice, then entry or partition
  assign rg_fence_index = {rg_fence_slice, rg_fence_entry};
  assign rg_poison_index = {rg_poison_slice, rg_poison_entry};
  assign rg_cnt_index = {rg_cnt_slice, rg_cnt_part};

  // Assemble the current words of the array registers
  always @(*) begin
    rg_hart_part_word = {APB_DATA_W{1'b0}};
    for (k = 0; k < HARTS_PER_REG; k = k + 1) begin
      rg_hart_part_word[k*HART_FIELD_W+:PART_W] =
          rg_hart_part_q[(rg_hart_part_idx*HARTS_PER_REG+k)*PART_W+:PART_W];
    end
  end

  assign rg_quota_word = {{(APB_DATA_W - TRK_W) {1'b0}}, rg_quota_q[rg_quota_idx*TRK_W+:TRK_W]};

  // Select the per-slice state named by the address
  assign rg_sel_rec = rg_log_rec[rg_err_slice*ERR_REC_W+:ERR_REC_W];
  assign rg_sel_err_line = rg_sel_rec[ERF_LINE_LSB+:LINE_W];
  assign rg_sel_err_addr = {rg_sel_err_line, {LINE_OFFSET_W{1'b0}}};
  // A clear reaches a table a cycle after its write completes, so an entry that is being
  // cleared already reads as free to the transfer that follows
  assign rg_fence_going = rg_fence_clear_o[rg_fence_slice] ?
      ({{(NUM_FENCE - 1) {1'b0}}, 1'b1} << rg_fence_clear_index_o) : {NUM_FENCE{1'b0}};
  assign rg_pz_going = rg_pz_clear_o[rg_poison_slice] ?
      ({{(NUM_POISON - 1) {1'b0}}, 1'b1} << rg_pz_clear_index_o) : {NUM_POISON{1'b0}};

  assign rg_sel_fence_valid = tp_fence_valid_i[rg_fence_index] && !rg_fence_going[rg_fence_entry];
  assign rg_sel_fence_set = tp_fence_set_i[(rg_fence_index)*SET_W+:SET_W];
  assign rg_sel_fence_way = tp_fence_way_i[(rg_fence_index)*WAY_W+:WAY_W];
  assign rg_sel_flush_ctrl = rg_flush_ctrl_q[rg_flush_slice*APB_DATA_W+:APB_DATA_W];
  assign rg_sel_pz_valid = mem_pz_valid_i[rg_poison_index] && !rg_pz_going[rg_poison_entry];
  assign rg_sel_pz_line = mem_pz_line_i[(rg_poison_index)*LINE_W+:LINE_W];
  assign rg_sel_pz_addr = rg_sel_pz_valid ? {rg_sel_pz_line, {LINE_OFFSET_W{1'b0}}} : {ADDR_W{1'b0}};

  // Merge the strobed bytes into the old word
  genvar lane;
  generate
    for (lane = 0; lane < APB_STRB_W; lane = lane + 1) begin : g_strb
      assign rg_strb_mask[lane*8+:8] = {8{s_apb_pstrb[lane]}};
    end
  endgenerate

  assign rg_hart_part_merged = (rg_hart_part_word & ~rg_strb_mask) | (s_apb_pwdata & rg_strb_mask);
  assign rg_quota_merged = (rg_quota_word & ~rg_strb_mask) | (s_apb_pwdata & rg_strb_mask);
  assign rg_quota_legal = (rg_quota_merged >= QUOTA_MIN) && (rg_quota_merged <= QUOTA_MAX);
  assign rg_w_merged = s_apb_pwdata & rg_strb_mask;
  assign rg_irq_enable_merged = (rg_irq_enable_q & ~rg_strb_mask[NUM_SLICES-1:0]) |
      rg_w_merged[NUM_SLICES-1:0];
  assign rg_inj_ctrl_merged = ((rg_inj_ctrl_q & ~rg_strb_mask) | rg_w_merged);
  assign rg_inj_bits_merged = ((rg_inj_bits_q & ~rg_strb_mask) | rg_w_merged) & INJ_BITS_MASK;
  assign rg_inj_ways_merged = ((rg_inj_ways_q & ~rg_strb_mask) | rg_w_merged) & INJ_WAYS_MASK;
  assign rg_inj_bit2_merged = ((rg_inj_bit2_q & ~rg_strb_mask) | rg_w_merged) & INJ_BIT2_MASK;
  assign rg_flush_ctrl_merged = ((rg_sel_flush_ctrl & ~rg_strb_mask) | rg_w_merged);
  assign rg_cnt_merged = (((rg_cnt_word == RG_CNT_HIT) ?
      rg_hit[rg_cnt_index*CNT_W+:CNT_W] :
      rg_miss[rg_cnt_index*CNT_W+:CNT_W]) & ~rg_strb_mask) | rg_w_merged;

  // An arm names a slice that must exist
  assign rg_inj_slice = rg_inj_ctrl_merged[SLICE_IDX_W-1:0];
  assign rg_inj_slice_ok = ({2'b00, rg_inj_ctrl_merged[2:0]} < SLICE_LIMIT);
  assign rg_inj_arm = rg_inj_ctrl_merged[INJ_ARM_POS];

  // Damage way WAY and every way of the mask
  assign rg_inj_ways = rg_inj_ways_q[NUM_WAYS-1:0] |
      ({{(NUM_WAYS - 1) {1'b0}}, 1'b1} << rg_inj_ctrl_merged[INJ_WAY_POS+:WAY_W]);

  // Select read data and judge the access
  always @(*) begin
    rg_read_ok   = 1'b1;
    rg_write_ok  = 1'b0;
    rg_read_data = {APB_DATA_W{1'b0}};
    if (rg_hit_hart_part) begin
      rg_write_ok  = 1'b1;
      rg_read_data = rg_hart_part_word;
    end else if (rg_hit_quota) begin
      rg_write_ok  = rg_quota_legal;
      rg_read_data = rg_quota_word;
    end else if (rg_in_err) begin
      rg_read_ok = rg_err_slice_ok;
      case (rg_err_word)
        RG_ERR_STATUS: begin
          rg_read_data[0] = rg_log_valid[rg_err_slice];
          rg_read_data[ERR_KIND_POS+:ERK_W] = rg_sel_rec[ERF_KIND_LSB+:ERK_W];
        end
        RG_ERR_COUNT: rg_read_data[COUNT_W-1:0] = rg_log_count[rg_err_slice*COUNT_W+:COUNT_W];
        RG_ERR_LOC: begin
          rg_read_data[ERR_SET_W-1:0] = rg_sel_rec[ERF_SET_LSB+:ERR_SET_W];
          rg_read_data[ERR_WAY_POS+:WAY_W] = rg_sel_rec[ERF_WAY_LSB+:WAY_W];
          rg_read_data[ERR_HART_POS+:HART_W] = rg_sel_rec[ERF_HART_LSB+:HART_W];
          rg_read_data[ERR_TRK_POS+:TRK_W] = rg_sel_rec[ERF_TRK_LSB+:TRK_W];
        end
        RG_ERR_ADDR_LO: rg_read_data = rg_sel_err_addr[APB_DATA_W-1:0];
        RG_ERR_ADDR_HI: rg_read_data[ADDR_HI_W-1:0] = rg_sel_err_addr[ADDR_W-1:APB_DATA_W];
        RG_ERR_SYNDROME: rg_read_data[ERR_SYN_W-1:0] = rg_sel_rec[ERF_SYN_LSB+:ERR_SYN_W];
        RG_ERR_CLEAR: rg_write_ok = rg_err_slice_ok;
        default: rg_read_ok = 1'b0;
      endcase
    end else if (rg_in_fence) begin
      rg_read_ok = rg_fence_slice_ok;
      if (rg_fence_word == RG_FENCE_VALID) begin
        rg_read_data[NUM_FENCE-1:0] = tp_fence_valid_i[rg_fence_slice*NUM_FENCE+:NUM_FENCE] &
            ~rg_fence_going;
      end else if (rg_fence_word == RG_FENCE_CLEAR) begin
        rg_write_ok = rg_fence_slice_ok;
      end else if (rg_fence_word[2]) begin
        rg_read_data[SET_W-1:0] = rg_sel_fence_set;
        rg_read_data[ENTRY_WAY_POS+:WAY_W] = rg_sel_fence_way;
        rg_read_data[ENTRY_VALID_POS] = rg_sel_fence_valid;
        if (!rg_sel_fence_valid) begin
          rg_read_data = {APB_DATA_W{1'b0}};
        end
      end else begin
        rg_read_ok = 1'b0;
      end
    end else if (rg_in_flush) begin
      rg_read_ok = rg_flush_slice_ok;
      if (rg_flush_word == RG_FLUSH_CTRL) begin
        rg_write_ok  = rg_flush_slice_ok && !rg_flush_busy[rg_flush_slice];
        rg_read_data = rg_sel_flush_ctrl;
      end else if (rg_flush_word == RG_FLUSH_STATUS) begin
        rg_read_data[0] = rg_flush_busy[rg_flush_slice];
        rg_read_data[1] = rg_flush_done_q[rg_flush_slice];
      end else begin
        rg_read_ok = 1'b0;
      end
    end else if (rg_in_poison) begin
      rg_read_ok = rg_poison_slice_ok;
      if (rg_poison_word == RG_POISON_VALID) begin
        rg_read_data[NUM_POISON-1:0] = mem_pz_valid_i[rg_poison_slice*NUM_POISON+:NUM_POISON] &
            ~rg_pz_going;
      end else if (rg_poison_word == RG_POISON_CLEAR) begin
        rg_write_ok = rg_poison_slice_ok;
      end else if (rg_poison_word[4]) begin
        rg_read_data = rg_poison_word[0] ? {{(2 * APB_DATA_W - ADDR_W) {1'b0}},
            rg_sel_pz_addr[ADDR_W-1:APB_DATA_W]} : rg_sel_pz_addr[APB_DATA_W-1:0];
      end else begin
        rg_read_ok = 1'b0;
      end
    end else if (rg_in_cnt) begin
      rg_read_ok = rg_cnt_slice_ok;
      case (rg_cnt_word)
        RG_CNT_HIT: begin
          rg_write_ok  = rg_cnt_slice_ok;
          rg_read_data = rg_hit[rg_cnt_index*CNT_W+:CNT_W];
        end
        RG_CNT_MISS: begin
          rg_write_ok  = rg_cnt_slice_ok;
          rg_read_data = rg_miss[rg_cnt_index*CNT_W+:CNT_W];
        end
        RG_CNT_OCC: rg_read_data[OCC_W-1:0] = rg_occ[rg_cnt_index*OCC_W+:OCC_W];
        default: rg_read_ok = 1'b0;
      endcase
    end else begin
      case (s_apb_paddr)
        RG_ADDR_ID:         rg_read_data = RG_ID_VALUE;
        RG_ADDR_VERSION:    rg_read_data = RG_VERSION_VALUE;
        RG_ADDR_CONFIG0:    rg_read_data = RG_CONFIG0_VALUE;
        RG_ADDR_CONFIG1:    rg_read_data = RG_CONFIG1_VALUE;
        RG_ADDR_OPTIONS:    rg_read_data = RG_OPTIONS_VALUE;
        RG_ADDR_IRQ_STATUS: rg_read_data[NUM_SLICES-1:0] = rg_log_valid;
        RG_ADDR_IRQ_ENABLE: begin
          rg_write_ok = 1'b1;
          rg_read_data[NUM_SLICES-1:0] = rg_irq_enable_q;
        end
        RG_ADDR_INJ_CTRL: begin
          rg_write_ok  = (ECC_EN == 0) || !rg_inj_arm || rg_inj_slice_ok;
          rg_read_data = rg_inj_ctrl_q;
        end
        RG_ADDR_INJ_BITS: begin
          rg_write_ok  = 1'b1;
          rg_read_data = rg_inj_bits_q;
        end
        RG_ADDR_INJ_WAYS: begin
          rg_write_ok  = 1'b1;
          rg_read_data = rg_inj_ways_q;
        end
        RG_ADDR_INJ_BIT2: begin
          rg_write_ok  = 1'b1;
          rg_read_data = rg_inj_bit2_q;
        end
        default:            rg_read_ok = 1'b0;
      endcase
    end
  end

  // Judge the transfer in its first cycle out of reset, normally the setup cycle, and answer
  // from registers. A transfer that began in reset waits until the cycle after reset ends.
  assign rg_capture  = s_apb_psel && !rg_ready_q;
  assign rg_complete = s_apb_psel && s_apb_penable && rg_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ready_q  <= 1'b0;
      rg_slverr_q <= 1'b0;
      rg_prdata_q <= {APB_DATA_W{1'b0}};
    end else begin
      rg_ready_q <= s_apb_psel && !rg_complete;
      if (rg_capture) begin
        rg_slverr_q <= s_apb_pwrite ? !rg_write_ok : !rg_read_ok;
        rg_prdata_q <= (!s_apb_pwrite && rg_read_ok) ? rg_read_data : {APB_DATA_W{1'b0}};
      end
    end
  end

  assign s_apb_pready = rg_ready_q;
  assign s_apb_pslverr = rg_slverr_q;
  assign s_apb_prdata = rg_prdata_q;

  // Write in the last access cycle
  assign rg_write_commit = rg_complete && s_apb_pwrite && !rg_slverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_hart_part_q <= {(NUM_HARTS * PART_W) {1'b0}};
    end else if (rg_write_commit && rg_hit_hart_part) begin
      for (k = 0; k < HARTS_PER_REG; k = k + 1) begin
        rg_hart_part_q[(rg_hart_part_idx*HARTS_PER_REG+k)*PART_W+:PART_W] <=
            rg_hart_part_merged[k*HART_FIELD_W+:PART_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_quota_q <= {NUM_PARTS{QUOTA_RESET}};
    end else if (rg_write_commit && rg_hit_quota) begin
      rg_quota_q[rg_quota_idx*TRK_W+:TRK_W] <= rg_quota_merged[TRK_W-1:0];
    end
  end

  assign cfg_hart_part_o = rg_hart_part_q;
  assign cfg_quota_o = rg_quota_q;

  // Interrupt enable and the interrupt itself
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_irq_enable_q <= {NUM_SLICES{1'b0}};
      rg_irq_q <= 1'b0;
    end else begin
      if (rg_write_commit && (s_apb_paddr == RG_ADDR_IRQ_ENABLE)) begin
        rg_irq_enable_q <= rg_irq_enable_merged;
      end
      rg_irq_q <= |(rg_log_valid & rg_irq_enable_q);
    end
  end

  assign irq_o = rg_irq_q;

  // Clear a log, write a counter
  always @(*) begin
    rg_log_clear  = {NUM_SLICES{1'b0}};
    rg_write_hit  = {(NUM_SLICES * NUM_PARTS) {1'b0}};
    rg_write_miss = {(NUM_SLICES * NUM_PARTS) {1'b0}};
    if (rg_write_commit && rg_in_err && (rg_err_word == RG_ERR_CLEAR)) begin
      rg_log_clear[rg_err_slice] = rg_w_merged[0];
    end
    if (rg_write_commit && rg_in_cnt && (rg_cnt_word == RG_CNT_HIT)) begin
      rg_write_hit[rg_cnt_index] = 1'b1;
    end
    if (rg_write_commit && rg_in_cnt && (rg_cnt_word == RG_CNT_MISS)) begin
      rg_write_miss[rg_cnt_index] = 1'b1;
    end
  end

  // Per-slice logs and counters
  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      apl_regs_log u_log (
          .clk           (clk),
          .rst_n         (rst_n),
          .rp_err_valid_i(rp_err_valid_i[slice]),
          .rp_err_i      (rp_err_i[slice*ERR_REC_W+:ERR_REC_W]),
          .rg_clear_i    (rg_log_clear[slice]),
          .rg_valid_o    (rg_log_valid[slice]),
          .rg_rec_o      (rg_log_rec[slice*ERR_REC_W+:ERR_REC_W]),
          .rg_count_o    (rg_log_count[slice*COUNT_W+:COUNT_W])
      );

      apl_regs_cnt #(
          .SETS(SETS)
      ) u_cnt (
          .clk            (clk),
          .rst_n          (rst_n),
          .rp_cnt_evt_i   (rp_cnt_evt_i[slice*CNT_EVT_W+:CNT_EVT_W]),
          .rg_write_hit_i (rg_write_hit[slice*NUM_PARTS+:NUM_PARTS]),
          .rg_write_miss_i(rg_write_miss[slice*NUM_PARTS+:NUM_PARTS]),
          .rg_write_data_i(rg_cnt_merged),
          .rg_hit_o       (rg_hit[slice*NUM_PARTS*CNT_W+:NUM_PARTS*CNT_W]),
          .rg_miss_o      (rg_miss[slice*NUM_PARTS*CNT_W+:NUM_PARTS*CNT_W]),
          .rg_occ_o       (rg_occ[slice*NUM_PARTS*OCC_W+:NUM_PARTS*OCC_W])
      );
    end
  endgenerate

  // Injection fields, and a one-cycle request to the armed slice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_inj_ctrl_q <= {APB_DATA_W{1'b0}};
      rg_inj_bits_q <= {APB_DATA_W{1'b0}};
      rg_inj_ways_q <= {APB_DATA_W{1'b0}};
      rg_inj_bit2_q <= {APB_DATA_W{1'b0}};
      rg_inj_dir_o  <= {NUM_SLICES{1'b0}};
      rg_inj_data_o <= {NUM_SLICES{1'b0}};
      rg_inj_req_o  <= {INJ_REQ_W{1'b0}};
    end else begin
      rg_inj_dir_o  <= {NUM_SLICES{1'b0}};
      rg_inj_data_o <= {NUM_SLICES{1'b0}};
      if ((ECC_EN != 0) && rg_write_commit && (s_apb_paddr == RG_ADDR_INJ_BITS)) begin
        rg_inj_bits_q <= rg_inj_bits_merged;
      end
      if ((ECC_EN != 0) && rg_write_commit && (s_apb_paddr == RG_ADDR_INJ_WAYS)) begin
        rg_inj_ways_q <= rg_inj_ways_merged;
      end
      if ((ECC_EN != 0) && rg_write_commit && (s_apb_paddr == RG_ADDR_INJ_BIT2)) begin
        rg_inj_bit2_q <= rg_inj_bit2_merged;
      end
      if ((ECC_EN != 0) && rg_write_commit && (s_apb_paddr == RG_ADDR_INJ_CTRL)) begin
        rg_inj_ctrl_q <= rg_inj_ctrl_merged & INJ_CTRL_MASK;
        if (rg_inj_arm) begin
          rg_inj_dir_o[rg_inj_slice] <= !rg_inj_ctrl_merged[INJ_TARGET_POS];
          rg_inj_data_o[rg_inj_slice] <= rg_inj_ctrl_merged[INJ_TARGET_POS];
          rg_inj_req_o[IJF_WAYS_LSB+:NUM_WAYS] <= rg_inj_ways;
          rg_inj_req_o[IJF_BIT0_LSB+:INJ_SEL_W] <= rg_inj_bits_q[0+:INJ_SEL_W];
          rg_inj_req_o[IJF_BIT1_LSB+:INJ_SEL_W] <= rg_inj_bits_q[INJ_BIT1_POS+:INJ_SEL_W];
          rg_inj_req_o[IJF_TWO_LSB] <= rg_inj_ctrl_merged[INJ_TWO_POS];
          rg_inj_req_o[IJF_BIT2_LSB+:INJ_SEL_W] <= rg_inj_bit2_q[0+:INJ_SEL_W];
          rg_inj_req_o[IJF_THREE_LSB] <= rg_inj_ctrl_merged[INJ_THREE_POS];
        end
      end
    end
  end

  // Fence and poisoned-line clears, one entry per write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_fence_clear_o <= {NUM_SLICES{1'b0}};
      rg_fence_clear_index_o <= {FENCE_IDX_W{1'b0}};
      rg_pz_clear_o <= {NUM_SLICES{1'b0}};
      rg_pz_clear_index_o <= {POISON_IDX_W{1'b0}};
    end else begin
      rg_fence_clear_o <= {NUM_SLICES{1'b0}};
      rg_pz_clear_o <= {NUM_SLICES{1'b0}};
      if ((ECC_EN != 0) && rg_write_commit && rg_in_fence && (rg_fence_word == RG_FENCE_CLEAR)) begin
        rg_fence_clear_o[rg_fence_slice] <= rg_w_merged[CLEAR_POS];
        rg_fence_clear_index_o <= rg_w_merged[FENCE_IDX_W-1:0];
      end
      if (rg_write_commit && rg_in_poison && (rg_poison_word == RG_POISON_CLEAR)) begin
        rg_pz_clear_o[rg_poison_slice] <= rg_w_merged[CLEAR_POS];
        rg_pz_clear_index_o <= rg_w_merged[POISON_IDX_W-1:0];
      end
    end
  end

  // Partition flush controls of every slice
  assign rg_flush_busy = rg_flush_busy_q | mt_flush_busy_i;

  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_flush
      localparam [SLICE_IDX_W-1:0] SLICE_ID = slice;

      wire write_here;
      wire start_here;
      wire [APB_DATA_W-1:0] ctrl;

      assign write_here = rg_write_commit && rg_in_flush && (rg_flush_word == RG_FLUSH_CTRL) &&
          (rg_flush_slice == SLICE_ID);
      assign start_here = write_here && rg_flush_ctrl_merged[FLUSH_START_POS];
      assign ctrl = rg_flush_ctrl_q[slice*APB_DATA_W+:APB_DATA_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rg_flush_ctrl_q[slice*APB_DATA_W+:APB_DATA_W] <= {APB_DATA_W{1'b0}};
          rg_flush_busy_q[slice] <= 1'b0;
          rg_flush_done_q[slice] <= 1'b0;
          rg_flush_start_o[slice] <= 1'b0;
        end else begin
          if (write_here) begin
            rg_flush_ctrl_q[slice*APB_DATA_W+:APB_DATA_W] <= rg_flush_ctrl_merged & FLUSH_CTRL_MASK;
          end
          rg_flush_start_o[slice] <= start_here;
          if (start_here) begin
            rg_flush_busy_q[slice] <= 1'b1;
            rg_flush_done_q[slice] <= 1'b0;
          end else if (mt_flush_done_i[slice]) begin
            rg_flush_busy_q[slice] <= 1'b0;
            rg_flush_done_q[slice] <= 1'b1;
          end
        end
      end

      assign rg_flush_ways_o[slice*NUM_WAYS+:NUM_WAYS] = ctrl[NUM_WAYS-1:0];
      assign rg_flush_part_o[slice*PART_W+:PART_W] = ctrl[FLUSH_PART_POS+:PART_W];
      assign rg_flush_by_part_o[slice] = ctrl[FLUSH_BY_PART_POS];
      assign rg_flush_flush_o[slice] = ctrl[FLUSH_FLUSH_POS];
    end
  endgenerate

endmodule
