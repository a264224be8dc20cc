// Slice error and counter reports

module apl_regs_report #(
    parameter integer SETS = 2048
) (
    clk,
    rst_n,
    tp_ecc_valid_i,
    tp_ecc_double_i,
    tp_ecc_set_i,
    tp_ecc_way_i,
    tp_ecc_unfenced_i,
    tp_ecc_syndrome_i,
    tp_ecc_more_i,
    dt_ecc_valid_i,
    dt_ecc_double_i,
    dt_ecc_set_i,
    dt_ecc_way_i,
    dt_ecc_syndrome_i,
    dt_wbb_valid_i,
    dt_wbb_poison_i,
    mem_pz_evt_valid_i,
    mem_pz_evt_full_i,
    mem_pz_evt_line_i,
    mem_err_valid_i,
    mem_err_write_i,
    mem_err_line_i,
    hm_err_valid_i,
    hm_err_trk_i,
    hm_err_hart_i,
    hm_err_more_i,
    tp_evt_valid_i,
    tp_evt_hit_i,
    tp_evt_part_i,
    tp_evt_fill_i,
    tp_evt_fill_part_i,
    tp_evt_drop_i,
    tp_evt_drop_part_i,
    tp_evt_move_i,
    tp_evt_move_part_i,
    tp_evt_lost_i,
    rp_err_valid_o,
    rp_err_o,
    rp_cnt_evt_o
);

  `include "apl_cfg.vh"
  `include "apl_regs.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer SOURCES = 5;
  localparam integer SRC_DATA = 0;
  localparam integer SRC_DIR = 1;
  localparam integer SRC_POISON = 2;
  localparam integer SRC_AXI = 3;
  localparam integer SRC_PROTOCOL = 4;

  input wire clk;
  input wire rst_n;

  // Directory check
  input wire tp_ecc_valid_i;
  input wire tp_ecc_double_i;
  input wire [SET_W-1:0] tp_ecc_set_i;
  input wire [WAY_W-1:0] tp_ecc_way_i;
  input wire tp_ecc_unfenced_i;
  input wire [ERR_SYN_W-1:0] tp_ecc_syndrome_i;
  input wire [WAY_W-1:0] tp_ecc_more_i;

  // Data check, and the buffer write of the same beat
  input wire dt_ecc_valid_i;
  input wire dt_ecc_double_i;
  input wire [SET_W-1:0] dt_ecc_set_i;
  input wire [WAY_W-1:0] dt_ecc_way_i;
  input wire [ERR_SYN_W-1:0] dt_ecc_syndrome_i;
  input wire dt_wbb_valid_i;
  input wire dt_wbb_poison_i;

  // Memory port
  input wire mem_pz_evt_valid_i;
  input wire mem_pz_evt_full_i;
  input wire [LINE_W-1:0] mem_pz_evt_line_i;
  input wire mem_err_valid_i;
  input wire mem_err_write_i;
  input wire [LINE_W-1:0] mem_err_line_i;

  // Home, with a second protocol error of the same cycle
  input wire hm_err_valid_i;
  input wire [TRK_W-1:0] hm_err_trk_i;
  input wire [HART_W-1:0] hm_err_hart_i;
  input wire hm_err_more_i;

  // Tag pipeline counter events
  input wire tp_evt_valid_i;
  input wire tp_evt_hit_i;
  input wire [PART_W-1:0] tp_evt_part_i;
  input wire tp_evt_fill_i;
  input wire [PART_W-1:0] tp_evt_fill_part_i;
  input wire tp_evt_drop_i;
  input wire [PART_W-1:0] tp_evt_drop_part_i;
  input wire tp_evt_move_i;
  input wire [PART_W-1:0] tp_evt_move_part_i;
  input wire [NUM_PARTS*WAY_COUNT_W-1:0] tp_evt_lost_i;

  // To the register block
  output reg rp_err_valid_o;
  output reg [ERR_REC_W-1:0] rp_err_o;
  output reg [CNT_EVT_W-1:0] rp_cnt_evt_o;

  wire rp_victim;
  wire [SOURCES-1:0] rp_src;
  reg [ERR_EXTRA_W-1:0] rp_extra;
  reg [ERR_REC_W-1:0] rp_rec;
  wire [CNT_EVT_W-1:0] rp_cnt;
  integer index;

  // A double error in a beat bound for the buffer is reported once, as a poisoned line
  assign rp_victim = dt_ecc_double_i && dt_wbb_valid_i && dt_wbb_poison_i;

  assign rp_src[SRC_DATA] = dt_ecc_valid_i && !rp_victim;
  assign rp_src[SRC_DIR] = tp_ecc_valid_i;
  assign rp_src[SRC_POISON] = mem_pz_evt_valid_i;
  assign rp_src[SRC_AXI] = mem_err_valid_i;
  assign rp_src[SRC_PROTOCOL] = hm_err_valid_i;

  // Count the reports that lose to the first, with the other damaged ways of a directory row
  // and the home's second protocol error
  always @* begin
    rp_extra = {ERR_EXTRA_W{1'b0}};
    for (index = 0; index < SOURCES; index = index + 1) begin
      rp_extra = rp_extra + {{(ERR_EXTRA_W - 1) {1'b0}}, rp_src[index]};
    end
    rp_extra = rp_extra - {{(ERR_EXTRA_W - 1) {1'b0}}, |rp_src};
    if (hm_err_valid_i && hm_err_more_i) begin
      rp_extra = rp_extra + {{(ERR_EXTRA_W - 1) {1'b0}}, 1'b1};
    end
    if (tp_ecc_valid_i) begin
      rp_extra = rp_extra + {{(ERR_EXTRA_W - WAY_W) {1'b0}}, tp_ecc_more_i};
    end
  end

  // Keep the source with the lowest kind in full
  always @* begin
    rp_rec = {ERR_REC_W{1'b0}};
    rp_rec[ERF_EXTRA_LSB+:ERR_EXTRA_W] = rp_extra;
    if (rp_src[SRC_DATA]) begin
      rp_rec[ERF_KIND_LSB+:ERK_W] = dt_ecc_double_i ? ERK_DATA_UE : ERK_DATA_CE;
      rp_rec[ERF_SET_LSB+:SET_W] = dt_ecc_set_i;
      rp_rec[ERF_WAY_LSB+:WAY_W] = dt_ecc_way_i;
      rp_rec[ERF_SYN_LSB+:ERR_SYN_W] = dt_ecc_syndrome_i;
    end else if (rp_src[SRC_DIR]) begin
      rp_rec[ERF_KIND_LSB+:ERK_W] = !tp_ecc_double_i ? ERK_DIR_CE :
          (tp_ecc_unfenced_i ? ERK_DIR_UE_UNFENCED : ERK_DIR_UE);
      rp_rec[ERF_SET_LSB+:SET_W] = tp_ecc_set_i;
      rp_rec[ERF_WAY_LSB+:WAY_W] = tp_ecc_way_i;
      rp_rec[ERF_SYN_LSB+:ERR_SYN_W] = tp_ecc_syndrome_i;
    end else if (rp_src[SRC_POISON]) begin
      rp_rec[ERF_KIND_LSB+:ERK_W]  = mem_pz_evt_full_i ? ERK_POISON_FULL : ERK_POISON;
      rp_rec[ERF_LINE_LSB+:LINE_W] = mem_pz_evt_line_i;
    end else if (rp_src[SRC_AXI]) begin
      rp_rec[ERF_KIND_LSB+:ERK_W]  = mem_err_write_i ? ERK_AXI_WRITE : ERK_AXI_READ;
      rp_rec[ERF_LINE_LSB+:LINE_W] = mem_err_line_i;
    end else if (rp_src[SRC_PROTOCOL]) begin
      rp_rec[ERF_KIND_LSB+:ERK_W]  = ERK_PROTOCOL;
      rp_rec[ERF_HART_LSB+:HART_W] = hm_err_hart_i;
      rp_rec[ERF_TRK_LSB+:TRK_W]   = hm_err_trk_i;
    end
  end

  // Pack the counter events
  assign rp_cnt[CEF_READ_LSB] = tp_evt_valid_i;
  assign rp_cnt[CEF_HIT_LSB] = tp_evt_hit_i;
  assign rp_cnt[CEF_PART_LSB+:PART_W] = tp_evt_part_i;
  assign rp_cnt[CEF_FILL_LSB] = tp_evt_fill_i;
  assign rp_cnt[CEF_FILL_PART_LSB+:PART_W] = tp_evt_fill_part_i;
  assign rp_cnt[CEF_DROP_LSB] = tp_evt_drop_i;
  assign rp_cnt[CEF_DROP_PART_LSB+:PART_W] = tp_evt_drop_part_i;
  assign rp_cnt[CEF_MOVE_LSB] = tp_evt_move_i;
  assign rp_cnt[CEF_MOVE_PART_LSB+:PART_W] = tp_evt_move_part_i;
  assign rp_cnt[CEF_LOST_LSB+:NUM_PARTS*WAY_COUNT_W] = tp_evt_lost_i;

  // Register both toward the top level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_err_valid_o <= 1'b0;
      rp_err_o <= {ERR_REC_W{1'b0}};
      rp_cnt_evt_o <= {CNT_EVT_W{1'b0}};
    end else begin
      rp_err_valid_o <= |rp_src;
      rp_err_o <= rp_rec;
      rp_cnt_evt_o <= rp_cnt;
    end
  end

endmodule
