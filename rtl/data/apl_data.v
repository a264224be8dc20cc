// Slice data array

module apl_data #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer ECC_EN     = 1,
    parameter integer AMO_EN     = 1
) (
    clk,
    rst_n,
    tp_start_valid_i,
    tp_start_i,
    ig_amo_attr_valid_i,
    ig_amo_attr_trk_i,
    ig_amo_attr_i,
    trk_djob_valid_i,
    dt_trk_djob_ready_o,
    trk_djob_i,
    ev_djob_valid_i,
    dt_ev_djob_ready_o,
    ev_djob_i,
    dt_ddone_valid_o,
    dt_ddone_o,
    dt_drsp_valid_o,
    dt_drsp_o,
    hm_snp_exp_i,
    rspo_valid_i,
    rspo_op_i,
    rspo_trk_i,
    ig_dat_valid_i,
    dt_dat_ready_o,
    ig_dat_i,
    ig_dat_elig_i,
    dt_pull_sent_o,
    dt_pull_wait_o,
    dt_pull_hart_o,
    mem_fill_valid_i,
    dt_fill_ready_o,
    mem_fill_i,
    dt_wbb_valid_o,
    dt_wbb_o,
    dt_dato_valid_o,
    ig_dato_ready_i,
    dt_dato_flit_o,
    dt_busy_o,
    dt_ecc_valid_o,
    dt_ecc_double_o,
    dt_ecc_set_o,
    dt_ecc_way_o,
    dt_ecc_syndrome_o,
    rg_inject_valid_i,
    dt_inject_ready_o,
    rg_inject_pos0_i,
    rg_inject_pos1_i,
    rg_inject_two_i,
    rg_inject_pos2_i,
    rg_inject_three_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);

  // Bank row {check bits, data}, data word w checked by check bits 8w to 8w+7
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;
  localparam integer CHECK_BITS = (ECC_EN != 0) ? DATA_ECC_W : 0;
  localparam integer ROW_W = DATA_W + CHECK_BITS;
  localparam integer INJ_POS_W = $clog2(DATA_W + DATA_ECC_W);

  // Queue and reservation sizes
  localparam integer READ_SLOTS = 2;
  localparam integer OUT_DEPTH = 4;
  localparam integer RD_DONE_DEPTH = 4;
  localparam integer WR_DONE_DEPTH = 2;
  localparam integer DONE_SOURCES = 4;
  localparam integer DONE_INDEX_W = $clog2(DONE_SOURCES);
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer RD_DONE_COUNT_W = $clog2(RD_DONE_DEPTH + 1);
  localparam integer RESV_W = OUT_COUNT_W + 1;
  localparam [RESV_W-1:0] OUT_LIMIT = OUT_DEPTH[RESV_W-1:0];

  // DAT out flits on their way from reads that issued, at most three of an atomic's stages
  localparam integer PEND_W = 2;
  localparam [RD_DONE_COUNT_W:0] RD_DONE_LIMIT = RD_DONE_DEPTH[RD_DONE_COUNT_W:0];

  // Writeback destination clears by tracker drop and eviction drop, the last beat's by entry
  localparam integer WBB_CLEARS = 2;

  // Array destination clears by tracker drop, the last beat's by entry
  localparam integer ARR_CLEARS = 1;

  `include "apl_data.vh"

  input wire clk;
  input wire rst_n;

  // Tracker starts, of which only the victim fields are used
  input wire tp_start_valid_i;
  input wire [START_W-1:0] tp_start_i;

  // Atomic attributes from decode
  input wire ig_amo_attr_valid_i;
  input wire [TRK_W-1:0] ig_amo_attr_trk_i;
  input wire [AMO_ATTR_W-1:0] ig_amo_attr_i;

  input wire trk_djob_valid_i;
  output wire dt_trk_djob_ready_o;
  input wire [DJOB_W-1:0] trk_djob_i;
  input wire ev_djob_valid_i;
  output wire dt_ev_djob_ready_o;
  input wire [DJOB_W-1:0] ev_djob_i;

  output wire dt_ddone_valid_o;
  output wire [DDONE_W-1:0] dt_ddone_o;
  output wire dt_drsp_valid_o;
  output wire [DRSP_W-1:0] dt_drsp_o;

  // Snoop answers that the collector waits for, indexed {tracker, hart}
  input wire [NUM_TRK*NUM_HARTS-1:0] hm_snp_exp_i;

  // RSP out flits leaving the slice
  input wire rspo_valid_i;
  input wire [RSPO_OP_W-1:0] rspo_op_i;
  input wire [TRK_W-1:0] rspo_trk_i;

  input wire ig_dat_valid_i;
  output wire dt_dat_ready_o;
  input wire [DATI_FLIT_W-1:0] ig_dat_i;
  input wire ig_dat_elig_i;

  // WriteData records for the ingress
  output wire [NUM_TRK_ALL-1:0] dt_pull_sent_o;
  output wire [NUM_TRK_ALL*BEATS_PER_LINE-1:0] dt_pull_wait_o;
  output wire [NUM_TRK_ALL*HART_W-1:0] dt_pull_hart_o;

  input wire mem_fill_valid_i;
  output wire dt_fill_ready_o;
  input wire [FILL_W-1:0] mem_fill_i;

  output wire dt_wbb_valid_o;
  output wire [WBW_W-1:0] dt_wbb_o;

  output wire dt_dato_valid_o;
  input wire ig_dato_ready_i;
  output wire [DATO_FLIT_W-1:0] dt_dato_flit_o;

  output wire dt_busy_o;

  output wire dt_ecc_valid_o;
  output wire dt_ecc_double_o;
  output wire [SET_W-1:0] dt_ecc_set_o;
  output wire [WAY_W-1:0] dt_ecc_way_o;
  output wire [ECC_CHECK_W-1:0] dt_ecc_syndrome_o;

  input wire rg_inject_valid_i;
  output wire dt_inject_ready_o;
  input wire [INJ_POS_W-1:0] rg_inject_pos0_i;
  input wire [INJ_POS_W-1:0] rg_inject_pos1_i;
  input wire rg_inject_two_i;
  input wire [INJ_POS_W-1:0] rg_inject_pos2_i;
  input wire rg_inject_three_i;

  // Job ports
  wire [DJK_W-1:0] dt_trk_kind;
  wire [DJK_W-1:0] dt_ev_kind;
  wire dt_trk_is_read;
  wire dt_ev_is_read;
  wire dt_trk_rdq_ready;
  wire dt_ev_rdq_ready;
  wire dt_trk_exp;
  wire dt_ev_exp;

  // Destination tables
  wire dt_arr_set_a;
  wire dt_arr_set_b;
  wire dt_arr_drop;
  wire [NUM_TRK_ALL-1:0] dt_arr_in_clear;
  wire [ARR_CLEARS-1:0] dt_arr_clear;
  wire [ARR_CLEARS*TRK_W-1:0] dt_arr_clear_id;
  wire dt_wbb_set_a;
  wire dt_wbb_set_b;
  wire dt_wbb_drop_a;
  wire dt_wbb_drop_b;
  wire [NUM_TRK-1:0] dt_wbb_in_clear;
  wire [WBB_CLEARS-1:0] dt_wbb_clear;
  wire [WBB_CLEARS*TRK_W-1:0] dt_wbb_clear_id;
  wire dt_fdest_set_a;
  wire dt_fdest_set_b;
  wire [ADEST_W-1:0] dt_trk_adest;
  wire [ADEST_W-1:0] dt_ev_adest;
  wire [FDEST_W-1:0] dt_trk_fdest;
  wire [FDEST_W-1:0] dt_ev_fdest;
  wire dt_arr_look_valid;
  wire [ADEST_W-1:0] dt_arr_look;
  wire dt_wbb_look_valid;
  wire [WBB_W-1:0] dt_wbb_look;
  wire dt_fdest_look_valid;
  wire [FDEST_W-1:0] dt_fdest_look;
  wire dt_fhead_look_valid;
  wire [FDEST_W-1:0] dt_fhead_look;
  wire [NUM_TRK_ALL-1:0] dt_arr_valid;
  wire [NUM_TRK-1:0] dt_wbb_valid;
  wire [NUM_TRK-1:0] dt_fdest_valid_unused;

  // Read slots
  wire dt_trk_rd_valid;
  wire dt_ev_rd_valid;
  wire [READ_SLOTS-1:0] dt_slot_ready;
  wire [READ_SLOTS*BANK_W-1:0] dt_slot_bank;
  wire dt_slot_first;
  wire dt_rd_hart;
  wire dt_rd_last;
  wire [BANK_W-1:0] dt_rd_bank;
  wire [ROW_ADDR_W-1:0] dt_rd_row;
  wire [DJOB_W-1:0] dt_rd_job;
  wire dt_rd_victim;
  wire dt_rd_amo;
  wire [READ_SLOTS-1:0] dt_slot_nobank;
  reg [READ_SLOTS-1:0] dt_slot_err_q;

  // Victim beats not yet read out, indexed {tracker, beat}
  wire [HST_W-1:0] dt_start_vic_state;
  wire dt_start_dirty;
  wire [NUM_TRK-1:0] dt_start_oh;
  wire [NUM_TRK-1:0] dt_vic_read_oh;
  wire [BEATS_PER_LINE-1:0] dt_vic_read_beat;
  reg [NUM_TRK*BEATS_PER_LINE-1:0] dt_vic_unread_q;
  wire [(1<<TRK_W)*BEATS_PER_LINE-1:0] dt_vic_unread_pad;

  // Reservations
  wire [OUT_COUNT_W-1:0] dt_out_count;
  wire [RESV_W-1:0] dt_out_resv;
  reg [PEND_W-1:0] dt_out_pend_q;
  wire [RD_DONE_COUNT_W-1:0] dt_rd_done_count;
  wire [RD_DONE_COUNT_W:0] dt_rd_done_resv;
  wire dt_out_ok;
  wire dt_hart_ok;
  wire dt_amo_ok;
  wire dt_wbb_ok;
  wire dt_rd_done_ok;

  // Scheduler
  wire dt_rd_issue;
  wire dt_rd_slot;
  wire [NUM_BANKS-1:0] dt_rd_claim;
  wire dt_in_grant;
  wire [NUM_BANKS-1:0] dt_in_claim;
  wire dt_fill_grant;
  wire [NUM_BANKS-1:0] dt_fill_claim;
  wire dt_scrub_grant;
  wire [NUM_BANKS-1:0] dt_scrub_claim;
  wire dt_fill_starved;

  // Read pipeline
  reg dt_rd_valid_s1_q;
  reg dt_rd_hart_s1_q;
  reg dt_rd_last_s1_q;
  reg dt_rd_slot_s1_q;
  reg [BANK_W-1:0] dt_rd_bank_s1_q;
  reg [ROW_ADDR_W-1:0] dt_rd_row_s1_q;
  reg [DJOB_W-1:0] dt_rd_job_s1_q;
  reg dt_rd_amo_s1_q;
  reg dt_rd_valid_s2_q;
  reg dt_rd_hart_s2_q;
  reg dt_rd_last_s2_q;
  reg dt_rd_slot_s2_q;
  reg [BANK_W-1:0] dt_rd_bank_s2_q;
  reg [ROW_ADDR_W-1:0] dt_rd_row_s2_q;
  reg [DJOB_W-1:0] dt_rd_job_s2_q;
  reg dt_rd_amo_s2_q;
  wire [ROW_W-1:0] dt_rd_row_data_s2;
  wire [DATA_W-1:0] dt_rd_data_s2;
  wire dt_rd_double_s2;
  wire dt_rd_job_err_s2;
  wire dt_rd_fail_s2;
  wire dt_rd_err_s2;
  wire dt_rd_hart_push;
  wire dt_rd_wbb_write;
  wire [DATO_FLIT_W-1:0] dt_rd_flit_s2;
  wire [DDONE_W-1:0] dt_rd_done_s2;

  // Fill path
  wire [TRK_W-1:0] dt_fill_in_trk;
  wire dt_out_room;
  wire dt_f_pending;
  wire [TRK_W-1:0] dt_f_trk;
  wire dt_f_last;
  wire dt_f_want;
  wire dt_f_go;
  wire dt_f_write;
  wire [BANK_W-1:0] dt_f_bank;
  wire [ROW_ADDR_W-1:0] dt_f_row;
  wire [DATA_W-1:0] dt_f_data;
  wire dt_f_out_push;
  wire [DATO_FLIT_W-1:0] dt_f_flit;
  wire dt_fill_done_ready;
  wire dt_fill_done_push;
  wire [DDONE_W-1:0] dt_fill_done;

  // Inbound path
  wire dt_in_accept;
  wire [TRK_W-1:0] dt_in_in_trk;
  wire dt_in_in_last;
  wire dt_in_in_snp;
  wire dt_in_use_wbb;
  wire dt_in_use_arr;
  wire dt_in_use_amo;
  wire [NUM_TRK_ALL-1:0] dt_in_take_oh;
  wire [NUM_TRK_ALL-1:0] dt_trk_use_wbb;
  wire [NUM_TRK_ALL-1:0] dt_trk_use_arr;
  wire [NUM_TRK_ALL-1:0] dt_trk_use_amo;
  wire dt_pull_set;
  wire [DEST_W-1:0] dt_in_in_dest;
  wire dt_i_wbb_wait;
  wire dt_i_want;
  wire dt_i_go;
  wire dt_i_write;
  wire [BANK_W-1:0] dt_i_bank;
  wire [ROW_ADDR_W-1:0] dt_i_row;
  wire [TRK_W-1:0] dt_i_trk;
  wire dt_i_last;
  wire [DATA_W-1:0] dt_i_data;
  wire dt_i_wbb_write;
  wire [WBB_W-1:0] dt_i_wbb;
  wire dt_in_done_ready;
  wire dt_in_done_push;
  wire [DDONE_W-1:0] dt_in_done;

  // Atomic jobs
  wire dt_amo_exp_set;
  wire dt_amo_look_valid;
  wire [NUM_TRK-1:0] dt_amo_exp;
  wire [NUM_TRK-1:0] dt_amo_in_clear;
  wire [TRK_W-1:0] dt_amo_look_trk;
  wire am_look_beat;
  wire dt_amo_opnd_valid;
  wire dt_amo_s1;
  wire dt_amo_valid_s5;
  wire dt_amo_push;
  wire [DATO_FLIT_W-1:0] dt_amo_flit_s3;
  wire dt_amo_fail_s5;
  wire dt_amo_write;
  wire [BANK_W-1:0] dt_amo_bank_s5;
  wire [ROW_ADDR_W-1:0] dt_amo_row_s5;
  wire [ROW_W-1:0] dt_amo_row_data_s5;
  wire dt_amo_done_ok;
  wire [ROW_ADDR_W-1:0] dt_second_row;

  // Scrub and injection
  wire dt_scrub_valid;
  wire [BANK_W-1:0] dt_scrub_bank;
  wire [ROW_ADDR_W-1:0] dt_scrub_row;
  wire [ROW_W-1:0] dt_scrub_data;
  wire [ROW_W-1:0] dt_fill_flip;
  wire [ROW_W-1:0] dt_in_flip;

  // Completions and outputs
  wire [DONE_SOURCES-1:0] dt_done_valid;
  wire [DONE_SOURCES*DDONE_W-1:0] dt_done_data;
  wire [(1<<DONE_INDEX_W)*DDONE_W-1:0] dt_done_pad;
  wire [DONE_SOURCES-1:0] dt_done_grant;
  wire [DONE_INDEX_W-1:0] dt_done_index;
  wire dt_done_any;
  reg dt_ddone_valid_q;
  reg [DDONE_W-1:0] dt_ddone_q;
  reg dt_wbb_valid_q;
  reg [WBW_W-1:0] dt_wbb_q;
  wire dt_out_push;
  wire [DATO_FLIT_W-1:0] dt_out_flit;
  wire dt_out_empty;
  wire dt_out_bypass;
  wire dt_out_q_valid;
  wire [DATO_FLIT_W-1:0] dt_out_q_flit;

  // Reservations keep these queues from overflowing, so their ready and count serve the checker
  wire dt_out_ready;
  wire dt_rd_done_ready;
  wire [1:0] dt_fill_done_count;
  wire [1:0] dt_in_done_count;
  wire dt_amo_done_ready;
  reg dt_busy_q;

  genvar entry;

  // Queue reads, send expectations and drops to the tables
  assign dt_trk_kind = trk_djob_i[DJF_KIND_LSB+:DJK_W];
  assign dt_ev_kind = ev_djob_i[DJF_KIND_LSB+:DJK_W];
  assign dt_trk_is_read = (dt_trk_kind == DJK_RD_HART) || (dt_trk_kind == DJK_RD_WBB) ||
      (dt_trk_kind == DJK_AMO);
  assign dt_ev_is_read = (dt_ev_kind == DJK_RD_HART) || (dt_ev_kind == DJK_RD_WBB);
  assign dt_trk_djob_ready_o = !dt_trk_is_read || dt_trk_rdq_ready;
  assign dt_ev_djob_ready_o = !dt_ev_is_read || dt_ev_rdq_ready;
  assign dt_trk_exp = trk_djob_valid_i && !dt_trk_is_read;
  assign dt_ev_exp = ev_djob_valid_i && !dt_ev_is_read;

  assign dt_trk_rd_valid = trk_djob_valid_i && dt_trk_is_read;
  assign dt_ev_rd_valid = ev_djob_valid_i && dt_ev_is_read;

  // Fill the destination tables
  assign dt_arr_set_a = dt_trk_exp && (dt_trk_kind == DJK_EXP_ARRAY);
  assign dt_arr_set_b = dt_ev_exp && (dt_ev_kind == DJK_EXP_ARRAY);
  assign dt_arr_drop = dt_trk_exp && (dt_trk_kind == DJK_DROP_ARRAY);
  assign dt_wbb_set_a = dt_trk_exp && (dt_trk_kind == DJK_EXP_WBB);
  assign dt_wbb_set_b = dt_ev_exp && (dt_ev_kind == DJK_EXP_WBB);
  assign dt_wbb_drop_a = dt_trk_exp && (dt_trk_kind == DJK_DROP_WBB);
  assign dt_wbb_drop_b = dt_ev_exp && (dt_ev_kind == DJK_DROP_WBB);
  assign dt_fdest_set_a = dt_trk_exp && (dt_trk_kind == DJK_EXP_FILL);
  assign dt_fdest_set_b = dt_ev_exp && (dt_ev_kind == DJK_EXP_FILL);
  assign dt_amo_exp_set = dt_trk_exp && (dt_trk_kind == DJK_EXP_AMO);
  assign dt_pull_set = dt_amo_exp_set || (dt_arr_set_a && trk_djob_i[DJF_PULL_LSB]);

  assign dt_trk_adest[ADF_SET_LSB+:SET_W] = trk_djob_i[DJF_LINE_LSB+SLICE_W+:SET_W];
  assign dt_trk_adest[ADF_WAY_LSB+:WAY_W] = trk_djob_i[DJF_WAY_LSB+:WAY_W];
  assign dt_trk_adest[ADF_TO_ARRAY_LSB] = trk_djob_i[DJF_TO_ARRAY_LSB];
  assign dt_ev_adest[ADF_SET_LSB+:SET_W] = ev_djob_i[DJF_LINE_LSB+SLICE_W+:SET_W];
  assign dt_ev_adest[ADF_WAY_LSB+:WAY_W] = ev_djob_i[DJF_WAY_LSB+:WAY_W];
  assign dt_ev_adest[ADF_TO_ARRAY_LSB] = ev_djob_i[DJF_TO_ARRAY_LSB];

  assign dt_trk_fdest[FDF_SET_LSB+:SET_W] = trk_djob_i[DJF_LINE_LSB+SLICE_W+:SET_W];
  assign dt_trk_fdest[FDF_WAY_LSB+:WAY_W] = trk_djob_i[DJF_WAY_LSB+:WAY_W];
  assign dt_trk_fdest[FDF_TO_ARRAY_LSB] = trk_djob_i[DJF_TO_ARRAY_LSB];
  assign dt_trk_fdest[FDF_TO_HART_LSB] = trk_djob_i[DJF_TO_HART_LSB];
  assign dt_trk_fdest[FDF_HART_LSB+:HART_W] = trk_djob_i[DJF_HART_LSB+:HART_W];
  assign dt_trk_fdest[FDF_TXN_LSB+:TXN_W] = trk_djob_i[DJF_TXN_LSB+:TXN_W];
  assign dt_trk_fdest[FDF_GRANT_LSB+:GRANT_W] = trk_djob_i[DJF_GRANT_LSB+:GRANT_W];
  assign dt_trk_fdest[FDF_ERR_LSB] = trk_djob_i[DJF_ERR_LSB];
  assign dt_ev_fdest[FDF_SET_LSB+:SET_W] = ev_djob_i[DJF_LINE_LSB+SLICE_W+:SET_W];
  assign dt_ev_fdest[FDF_WAY_LSB+:WAY_W] = ev_djob_i[DJF_WAY_LSB+:WAY_W];
  assign dt_ev_fdest[FDF_TO_ARRAY_LSB] = ev_djob_i[DJF_TO_ARRAY_LSB];
  assign dt_ev_fdest[FDF_TO_HART_LSB] = ev_djob_i[DJF_TO_HART_LSB];
  assign dt_ev_fdest[FDF_HART_LSB+:HART_W] = ev_djob_i[DJF_HART_LSB+:HART_W];
  assign dt_ev_fdest[FDF_TXN_LSB+:TXN_W] = ev_djob_i[DJF_TXN_LSB+:TXN_W];
  assign dt_ev_fdest[FDF_GRANT_LSB+:GRANT_W] = ev_djob_i[DJF_GRANT_LSB+:GRANT_W];
  assign dt_ev_fdest[FDF_ERR_LSB] = ev_djob_i[DJF_ERR_LSB];

  // Clear an array destination on its last beat, or when a drop says no data will come
  assign dt_arr_in_clear = {NUM_TRK_ALL{dt_in_accept && dt_in_in_last}} & dt_in_take_oh &
      dt_trk_use_arr;
  assign dt_arr_clear = dt_arr_drop;
  assign dt_arr_clear_id = trk_djob_i[DJF_TRK_LSB+:TRK_W];

  apl_data_dest #(
      .ENTRIES(NUM_TRK_ALL),
      .ID_W   (TRK_W),
      .WIDTH  (ADEST_W),
      .CLEARS (ARR_CLEARS)
  ) u_arr_dest (
      .clk            (clk),
      .rst_n          (rst_n),
      .dt_set_a_i     (dt_arr_set_a),
      .dt_set_a_id_i  (trk_djob_i[DJF_TRK_LSB+:TRK_W]),
      .dt_set_a_data_i(dt_trk_adest),
      .dt_set_b_i     (dt_arr_set_b),
      .dt_set_b_id_i  (ev_djob_i[DJF_TRK_LSB+:TRK_W]),
      .dt_set_b_data_i(dt_ev_adest),
      .dt_clear_i     (dt_arr_clear),
      .dt_clear_id_i  (dt_arr_clear_id),
      .dt_clear_oh_i  (dt_arr_in_clear),
      .dt_valid_o     (dt_arr_valid),
      .dt_look_id_i   (dt_in_in_trk),
      .dt_look_valid_o(dt_arr_look_valid),
      .dt_look_data_o (dt_arr_look)
  );

  // Clear a writeback destination on its last beat, or when a drop says no data will come
  assign dt_wbb_in_clear = {NUM_TRK{dt_in_accept && dt_in_in_last}} &
      dt_in_take_oh[NUM_TRK-1:0] & dt_trk_use_wbb[NUM_TRK-1:0];
  assign dt_wbb_clear = {dt_wbb_drop_b, dt_wbb_drop_a};
  assign dt_wbb_clear_id = {ev_djob_i[DJF_TRK_LSB+:TRK_W], trk_djob_i[DJF_TRK_LSB+:TRK_W]};

  apl_data_dest #(
      .ENTRIES(NUM_TRK),
      .ID_W   (TRK_W),
      .WIDTH  (WBB_W),
      .CLEARS (WBB_CLEARS)
  ) u_wbb_dest (
      .clk            (clk),
      .rst_n          (rst_n),
      .dt_set_a_i     (dt_wbb_set_a),
      .dt_set_a_id_i  (trk_djob_i[DJF_TRK_LSB+:TRK_W]),
      .dt_set_a_data_i(trk_djob_i[DJF_WBB_LSB+:WBB_W]),
      .dt_set_b_i     (dt_wbb_set_b),
      .dt_set_b_id_i  (ev_djob_i[DJF_TRK_LSB+:TRK_W]),
      .dt_set_b_data_i(ev_djob_i[DJF_WBB_LSB+:WBB_W]),
      .dt_clear_i     (dt_wbb_clear),
      .dt_clear_id_i  (dt_wbb_clear_id),
      .dt_clear_oh_i  (dt_wbb_in_clear),
      .dt_valid_o     (dt_wbb_valid),
      .dt_look_id_i   (dt_in_in_trk),
      .dt_look_valid_o(dt_wbb_look_valid),
      .dt_look_data_o (dt_wbb_look)
  );

  // Clear a fill destination once its last beat has moved, so that a held head can look it up
  apl_data_dest #(
      .ENTRIES(NUM_TRK),
      .ID_W   (TRK_W),
      .WIDTH  (FDEST_W),
      .LOOKS  (2)
  ) u_fill_dest (
      .clk            (clk),
      .rst_n          (rst_n),
      .dt_set_a_i     (dt_fdest_set_a),
      .dt_set_a_id_i  (trk_djob_i[DJF_TRK_LSB+:TRK_W]),
      .dt_set_a_data_i(dt_trk_fdest),
      .dt_set_b_i     (dt_fdest_set_b),
      .dt_set_b_id_i  (ev_djob_i[DJF_TRK_LSB+:TRK_W]),
      .dt_set_b_data_i(dt_ev_fdest),
      .dt_clear_i     (dt_f_go && dt_f_last),
      .dt_clear_id_i  (dt_f_trk),
      .dt_clear_oh_i  ({NUM_TRK{1'b0}}),
      .dt_valid_o     (dt_fdest_valid_unused),
      .dt_look_id_i   ({dt_f_trk, dt_fill_in_trk}),
      .dt_look_valid_o({dt_fhead_look_valid, dt_fdest_look_valid}),
      .dt_look_data_o ({dt_fhead_look, dt_fdest_look})
  );

  // Hold read jobs in two slots, so that one bank conflict does not stall the path
  apl_data_rdq #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .AMO_EN    (AMO_EN)
  ) u_rdq (
      .clk               (clk),
      .rst_n             (rst_n),
      .dt_trk_rd_valid_i (dt_trk_rd_valid),
      .dt_trk_rdq_ready_o(dt_trk_rdq_ready),
      .trk_djob_i        (trk_djob_i),
      .dt_ev_rd_valid_i  (dt_ev_rd_valid),
      .dt_ev_rdq_ready_o (dt_ev_rdq_ready),
      .ev_djob_i         (ev_djob_i),
      .dt_out_ok_i       (dt_out_ok),
      .dt_hart_ok_i      (dt_hart_ok),
      .dt_wbb_ok_i       (dt_wbb_ok),
      .dt_rd_done_ok_i   (dt_rd_done_ok),
      .dt_amo_ok_i       (dt_amo_ok),
      .dt_amo_look_trk_o (dt_amo_look_trk),
      .am_look_beat_i    (am_look_beat),
      .dt_rd_issue_i     (dt_rd_issue),
      .dt_rd_slot_i      (dt_rd_slot),
      .dt_slot_ready_o   (dt_slot_ready),
      .dt_slot_bank_o    (dt_slot_bank),
      .dt_slot_first_o   (dt_slot_first),
      .dt_slot_nobank_o  (dt_slot_nobank),
      .dt_rd_hart_o      (dt_rd_hart),
      .dt_rd_amo_o       (dt_rd_amo),
      .dt_rd_last_o      (dt_rd_last),
      .dt_rd_bank_o      (dt_rd_bank),
      .dt_rd_row_o       (dt_rd_row),
      .dt_rd_job_o       (dt_rd_job),
      .dt_rd_victim_o    (dt_rd_victim)
  );

  // Reserve DAT out space and completion space before a read issues
  assign dt_amo_s1 = dt_rd_valid_s1_q && dt_rd_amo_s1_q;
  assign dt_out_resv = {1'b0, dt_out_count} + {{(RESV_W - PEND_W) {1'b0}}, dt_out_pend_q};
  assign dt_rd_done_resv = {1'b0, dt_rd_done_count} +
      {{RD_DONE_COUNT_W{1'b0}}, dt_rd_valid_s1_q && dt_rd_last_s1_q && !dt_rd_amo_s1_q} +
      {{RD_DONE_COUNT_W{1'b0}}, dt_rd_valid_s2_q && dt_rd_last_s2_q && !dt_rd_amo_s2_q};
  assign dt_out_ok = !dt_fill_starved && (dt_out_resv < OUT_LIMIT);

  // Count the flits of issued reads until they reach DAT out, which is at most one a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_out_pend_q <= {PEND_W{1'b0}};
    end else begin
      dt_out_pend_q <= dt_out_pend_q +
          {{(PEND_W - 1) {1'b0}}, dt_rd_issue && (dt_rd_hart || dt_rd_amo)} -
          {{(PEND_W - 1) {1'b0}}, dt_rd_hart_push || dt_amo_push};
    end
  end
  assign dt_rd_done_ok = (dt_rd_done_resv < RD_DONE_LIMIT);

  // Hold a hit read for a cycle after an atomic's read, whose old value takes DAT out a
  // cycle later than hit data would. The read slots add DAT out space to both.
  assign dt_hart_ok = !dt_amo_s1;
  assign dt_amo_ok = dt_amo_done_ok;

  // Hold victim reads while inbound data waits for the writeback port
  assign dt_wbb_ok = !dt_i_wbb_wait;

  // Mark both victim beats unread from the start of a miss with an M or O victim, so that a fill
  // that overtakes the read-out job is held too. Clear each beat as its read issues, because
  // the bank is read in that cycle and a later write cannot reach it.
  assign dt_start_vic_state = tp_start_i[STF_VIC_STATE_LSB+:HST_W];
  assign dt_start_dirty = tp_start_valid_i && (tp_start_i[STF_MODE_LSB+:STM_W] == STM_ACTIVE) &&
      tp_start_i[STF_VIC_VALID_LSB] &&
      ((dt_start_vic_state == HST_M) || (dt_start_vic_state == HST_O));
  assign dt_start_oh = trk_one_hot(dt_start_dirty, tp_start_i[STF_TRK_LSB+:TRK_W]);
  assign dt_vic_read_oh = trk_one_hot(dt_rd_issue && dt_rd_victim, dt_rd_job[DJF_TRK_LSB+:TRK_W]);
  assign dt_vic_read_beat = {{(BEATS_PER_LINE - 1) {1'b0}}, 1'b1} << dt_rd_last;
  assign dt_vic_unread_pad = {
    {(((1 << TRK_W) - NUM_TRK) * BEATS_PER_LINE) {1'b0}}, dt_vic_unread_q
  };

  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_vic
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_vic_unread_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= {BEATS_PER_LINE{1'b0}};
        end else if (dt_start_oh[entry]) begin
          dt_vic_unread_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= {BEATS_PER_LINE{1'b1}};
        end else if (dt_vic_read_oh[entry]) begin
          dt_vic_unread_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <=
              dt_vic_unread_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] & ~dt_vic_read_beat;
        end
      end
    end
  endgenerate

  // Move fill beats into the array and out to the requester
  assign dt_fill_in_trk = mem_fill_i[FLF_TRK_LSB+:TRK_W];
  assign dt_out_room = !dt_rd_hart_push && !dt_amo_push &&
      (dt_fill_starved ? (dt_out_resv < OUT_LIMIT) : ((dt_out_resv + 1'b1) < OUT_LIMIT));

  apl_data_fill #(
      .SETS(SETS)
  ) u_fill (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mem_fill_valid_i     (mem_fill_valid_i),
      .dt_fill_ready_o      (dt_fill_ready_o),
      .mem_fill_i           (mem_fill_i),
      .dt_fdest_look_valid_i(dt_fdest_look_valid),
      .dt_fdest_look_i      (dt_fdest_look),
      .dt_fhead_look_valid_i(dt_fhead_look_valid),
      .dt_fhead_look_i      (dt_fhead_look),
      .dt_vic_unread_i      (dt_vic_unread_pad),
      .dt_fill_grant_i      (dt_fill_grant),
      .dt_out_room_i        (dt_out_room),
      .dt_fill_done_ready_i (dt_fill_done_ready),
      .dt_f_pending_o       (dt_f_pending),
      .dt_f_trk_o           (dt_f_trk),
      .dt_f_last_o          (dt_f_last),
      .dt_f_want_o          (dt_f_want),
      .dt_f_go_o            (dt_f_go),
      .dt_f_write_o         (dt_f_write),
      .dt_f_bank_o          (dt_f_bank),
      .dt_f_row_o           (dt_f_row),
      .dt_f_data_o          (dt_f_data),
      .dt_f_out_push_o      (dt_f_out_push),
      .dt_f_flit_o          (dt_f_flit),
      .dt_fill_done_push_o  (dt_fill_done_push),
      .dt_fill_done_o       (dt_fill_done)
  );

  // Send a snoop line to its writeback entry when one is expected
  assign dt_in_in_trk = ig_dat_i[DATIF_TRK_LSB+:TRK_W];
  assign dt_in_in_last = ig_dat_i[DATIF_BEAT_LSB];
  assign dt_in_in_snp = (ig_dat_i[DATIF_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP_DATA);
  assign dt_in_accept = ig_dat_valid_i && dt_dat_ready_o;
  assign dt_in_use_amo = dt_amo_look_valid && !dt_in_in_snp;
  assign dt_in_use_wbb = !dt_in_use_amo && dt_wbb_look_valid && (dt_in_in_snp || !dt_arr_look_valid);
  assign dt_in_use_arr = dt_arr_look_valid && !dt_in_use_wbb && !dt_in_use_amo;
  assign dt_in_in_dest = dt_in_use_amo ? DEST_AMO :
      (dt_in_use_wbb ? DEST_WBB : (dt_in_use_arr ? DEST_ARRAY : DEST_NONE));

  // Choose the same way for every tracker from its own table entries, so that the clears wait
  // for the decode of the beat's tracker number and not for the look-ups
  assign dt_trk_use_amo = {{(NUM_TRK_ALL - NUM_TRK) {1'b0}}, dt_amo_exp} &
      {NUM_TRK_ALL{!dt_in_in_snp}};
  assign dt_trk_use_wbb = ~dt_trk_use_amo & {{(NUM_TRK_ALL - NUM_TRK) {1'b0}}, dt_wbb_valid} &
      ({NUM_TRK_ALL{dt_in_in_snp}} | ~dt_arr_valid);
  assign dt_trk_use_arr = dt_arr_valid & ~dt_trk_use_wbb & ~dt_trk_use_amo;

  // Queue inbound beats and move them into the array, the writeback port or the operand store
  apl_data_in #(
      .SETS(SETS)
  ) u_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .ig_dat_valid_i     (ig_dat_valid_i),
      .dt_dat_ready_o     (dt_dat_ready_o),
      .ig_dat_i           (ig_dat_i),
      .ig_dat_elig_i      (ig_dat_elig_i),
      .dt_in_in_dest_i    (dt_in_in_dest),
      .dt_arr_look_i      (dt_arr_look),
      .dt_wbb_look_i      (dt_wbb_look),
      .dt_vic_unread_i    (dt_vic_unread_pad),
      .dt_pull_set_i      (dt_pull_set),
      .dt_pull_trk_i      (trk_djob_i[DJF_TRK_LSB+:TRK_W]),
      .dt_pull_hart_i     (trk_djob_i[DJF_HART_LSB+:HART_W]),
      .hm_snp_exp_i       (hm_snp_exp_i),
      .rspo_valid_i       (rspo_valid_i),
      .rspo_op_i          (rspo_op_i),
      .rspo_trk_i         (rspo_trk_i),
      .dt_pull_sent_o     (dt_pull_sent_o),
      .dt_pull_wait_o     (dt_pull_wait_o),
      .dt_pull_hart_o     (dt_pull_hart_o),
      .dt_in_take_oh_o    (dt_in_take_oh),
      .dt_in_grant_i      (dt_in_grant),
      .dt_rd_wbb_write_i  (dt_rd_wbb_write),
      .dt_amo_write_i     (dt_amo_write),
      .dt_in_done_ready_i (dt_in_done_ready),
      .dt_i_wbb_wait_o    (dt_i_wbb_wait),
      .dt_i_want_o        (dt_i_want),
      .dt_i_go_o          (dt_i_go),
      .dt_i_write_o       (dt_i_write),
      .dt_i_bank_o        (dt_i_bank),
      .dt_i_row_o         (dt_i_row),
      .dt_i_trk_o         (dt_i_trk),
      .dt_i_last_o        (dt_i_last),
      .dt_i_data_o        (dt_i_data),
      .dt_i_wbb_write_o   (dt_i_wbb_write),
      .dt_i_wbb_o         (dt_i_wbb),
      .dt_amo_opnd_valid_o(dt_amo_opnd_valid),
      .dt_in_done_push_o  (dt_in_done_push),
      .dt_in_done_o       (dt_in_done),
      .dt_drsp_valid_o    (dt_drsp_valid_o),
      .dt_drsp_o          (dt_drsp_o)
  );

  // Schedule the banks
  apl_data_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .dt_rd_ready_i    (dt_slot_ready),
      .dt_rd_bank_i     (dt_slot_bank),
      .dt_rd_first_i    (dt_slot_first),
      .dt_rd_nobank_i   (dt_slot_nobank),
      .dt_amo_want_i    (dt_amo_write),
      .dt_amo_bank_i    (dt_amo_bank_s5),
      .dt_in_want_i     (dt_i_want),
      .dt_in_bank_i     (dt_i_bank),
      .dt_fill_want_i   (dt_f_want),
      .dt_fill_bank_i   (dt_f_bank),
      .dt_fill_pending_i(dt_f_pending),
      .dt_fill_moved_i  (dt_f_go),
      .dt_scrub_want_i  (dt_scrub_valid),
      .dt_scrub_bank_i  (dt_scrub_bank),
      .dt_rd_issue_o    (dt_rd_issue),
      .dt_rd_slot_o     (dt_rd_slot),
      .dt_rd_claim_o    (dt_rd_claim),
      .dt_in_grant_o    (dt_in_grant),
      .dt_in_claim_o    (dt_in_claim),
      .dt_fill_grant_o  (dt_fill_grant),
      .dt_fill_claim_o  (dt_fill_claim),
      .dt_scrub_grant_o (dt_scrub_grant),
      .dt_scrub_claim_o (dt_scrub_claim),
      .dt_fill_starved_o(dt_fill_starved)
  );

  // Access the banks
  apl_data_array #(
      .SETS  (SETS),
      .ECC_EN(ECC_EN)
  ) u_array (
      .clk              (clk),
      .dt_rd_claim_i    (dt_rd_claim),
      .dt_rd_row_i      (dt_rd_row),
      .dt_fill_claim_i  (dt_fill_claim),
      .dt_fill_row_i    (dt_f_row),
      .dt_fill_data_i   (dt_f_data),
      .dt_fill_flip_i   (dt_fill_flip),
      .dt_in_claim_i    (dt_in_claim),
      .dt_in_row_i      (dt_second_row),
      .dt_in_data_i     (dt_i_data),
      .dt_in_flip_i     (dt_in_flip),
      .dt_amo_write_i   (dt_amo_write),
      .dt_amo_row_data_i(dt_amo_row_data_s5),
      .dt_scrub_claim_i (dt_scrub_claim),
      .dt_scrub_row_i   (dt_scrub_row),
      .dt_scrub_data_i  (dt_scrub_data),
      .dt_rd_valid_s1_i (dt_rd_valid_s1_q),
      .dt_rd_bank_s1_i  (dt_rd_bank_s1_q),
      .dt_rd_data_s2_o  (dt_rd_row_data_s2)
  );

  // Carry the read beat down the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_rd_valid_s1_q <= 1'b0;
      dt_rd_valid_s2_q <= 1'b0;
    end else begin
      dt_rd_valid_s1_q <= dt_rd_issue;
      dt_rd_valid_s2_q <= dt_rd_valid_s1_q;
    end
  end

  always @(posedge clk) begin
    if (dt_rd_issue) begin
      dt_rd_hart_s1_q <= dt_rd_hart;
      dt_rd_last_s1_q <= dt_rd_last;
      dt_rd_slot_s1_q <= dt_rd_slot;
      dt_rd_bank_s1_q <= dt_rd_bank;
      dt_rd_row_s1_q  <= dt_rd_row;
      dt_rd_job_s1_q  <= dt_rd_job;
      dt_rd_amo_s1_q  <= dt_rd_amo;
    end
    if (dt_rd_valid_s1_q) begin
      dt_rd_hart_s2_q <= dt_rd_hart_s1_q;
      dt_rd_last_s2_q <= dt_rd_last_s1_q;
      dt_rd_slot_s2_q <= dt_rd_slot_s1_q;
      dt_rd_bank_s2_q <= dt_rd_bank_s1_q;
      dt_rd_row_s2_q  <= dt_rd_row_s1_q;
      dt_rd_job_s2_q  <= dt_rd_job_s1_q;
      dt_rd_amo_s2_q  <= dt_rd_amo_s1_q;
    end
  end

  // Check and correct the read beat, then handle scrub, injection and error events
  apl_data_ecc #(
      .SETS  (SETS),
      .ECC_EN(ECC_EN)
  ) u_ecc (
      .clk                (clk),
      .rst_n              (rst_n),
      .dt_rd_valid_s1_i   (dt_rd_valid_s1_q),
      .dt_rd_bank_s1_i    (dt_rd_bank_s1_q),
      .dt_rd_row_s1_i     (dt_rd_row_s1_q),
      .dt_rd_valid_s2_i   (dt_rd_valid_s2_q && !dt_rd_fail_s2),
      .dt_rd_bank_s2_i    (dt_rd_bank_s2_q),
      .dt_rd_row_s2_i     (dt_rd_row_s2_q),
      .dt_rd_set_s2_i     (dt_rd_job_s2_q[DJF_LINE_LSB+SLICE_W+:SET_W]),
      .dt_rd_way_s2_i     (dt_rd_job_s2_q[DJF_WAY_LSB+:WAY_W]),
      .dt_rd_row_data_s2_i(dt_rd_row_data_s2),
      .dt_rd_data_s2_o    (dt_rd_data_s2),
      .dt_rd_double_s2_o  (dt_rd_double_s2),
      .dt_fill_claim_i    (dt_fill_claim),
      .dt_fill_row_i      (dt_f_row),
      .dt_in_claim_i      (dt_in_claim),
      .dt_in_row_i        (dt_second_row),
      .dt_fill_write_i    (dt_f_write),
      .dt_in_write_i      (dt_i_write),
      .dt_scrub_grant_i   (dt_scrub_grant),
      .dt_scrub_valid_o   (dt_scrub_valid),
      .dt_scrub_bank_o    (dt_scrub_bank),
      .dt_scrub_row_o     (dt_scrub_row),
      .dt_scrub_data_o    (dt_scrub_data),
      .dt_fill_flip_o     (dt_fill_flip),
      .dt_in_flip_o       (dt_in_flip),
      .dt_ecc_valid_o     (dt_ecc_valid_o),
      .dt_ecc_double_o    (dt_ecc_double_o),
      .dt_ecc_set_o       (dt_ecc_set_o),
      .dt_ecc_way_o       (dt_ecc_way_o),
      .dt_ecc_syndrome_o  (dt_ecc_syndrome_o),
      .rg_inject_valid_i  (rg_inject_valid_i),
      .dt_inject_ready_o  (dt_inject_ready_o),
      .rg_inject_pos0_i   (rg_inject_pos0_i),
      .rg_inject_pos1_i   (rg_inject_pos1_i),
      .rg_inject_two_i    (rg_inject_two_i),
      .rg_inject_pos2_i   (rg_inject_pos2_i),
      .rg_inject_three_i  (rg_inject_three_i)
  );

  // A double error on beat 0 also marks beat 1 and the completion
  assign dt_rd_job_err_s2 = dt_rd_job_s2_q[DJF_ERR_LSB];

  // A read for an error response may land on a way that was never written, so its
  // data is not checked and goes out as zero
  assign dt_rd_fail_s2 = (dt_rd_hart_s2_q || dt_rd_amo_s2_q) && dt_rd_job_err_s2;
  assign dt_rd_err_s2 = dt_rd_job_err_s2 || dt_rd_double_s2 ||
      (dt_rd_last_s2_q && dt_slot_err_q[dt_rd_slot_s2_q]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_slot_err_q <= {READ_SLOTS{1'b0}};
    end else if (dt_rd_valid_s2_q && !dt_rd_last_s2_q) begin
      dt_slot_err_q[dt_rd_slot_s2_q] <= dt_rd_double_s2 && !dt_rd_fail_s2;
    end
  end

  assign dt_rd_hart_push = dt_rd_valid_s2_q && dt_rd_hart_s2_q;
  assign dt_rd_wbb_write = dt_rd_valid_s2_q && !dt_rd_hart_s2_q && !dt_rd_amo_s2_q;

  assign dt_rd_flit_s2[DATOF_OP_LSB+:DATO_OP_W] = DATO_COMP_DATA;
  assign dt_rd_flit_s2[DATOF_HART_LSB+:HART_W] = dt_rd_job_s2_q[DJF_HART_LSB+:HART_W];
  assign dt_rd_flit_s2[DATOF_TXN_LSB+:TXN_W] = dt_rd_job_s2_q[DJF_TXN_LSB+:TXN_W];
  assign dt_rd_flit_s2[DATOF_TRK_LSB+:TRK_W] = dt_rd_job_s2_q[DJF_TRK_LSB+:TRK_W];
  assign dt_rd_flit_s2[DATOF_BEAT_LSB+:BEAT_W] = dt_rd_last_s2_q;
  assign dt_rd_flit_s2[DATOF_GRANT_LSB+:GRANT_W] = dt_rd_job_s2_q[DJF_GRANT_LSB+:GRANT_W];
  assign dt_rd_flit_s2[DATOF_ERR_LSB] = dt_rd_err_s2;
  assign dt_rd_flit_s2[DATOF_DATA_LSB+:DATA_W] = dt_rd_fail_s2 ? {DATA_W{1'b0}} : dt_rd_data_s2;

  assign dt_rd_done_s2[DDF_KIND_LSB+:DJK_W] = dt_rd_job_s2_q[DJF_KIND_LSB+:DJK_W];
  assign dt_rd_done_s2[DDF_TRK_LSB+:TRK_W] = dt_rd_job_s2_q[DJF_TRK_LSB+:TRK_W];
  assign dt_rd_done_s2[DDF_ERR_LSB] = dt_rd_err_s2;

  // Clear an operand expectation as its operand is taken
  assign dt_amo_in_clear = {NUM_TRK{dt_in_accept}} & dt_in_take_oh[NUM_TRK-1:0] &
      dt_trk_use_amo[NUM_TRK-1:0];

  // Expect operands and run the atomic job
  generate
    if (AMO_EN != 0) begin : g_amo
      apl_data_job #(
          .SETS  (SETS),
          .ECC_EN(ECC_EN)
      ) u_job (
          .clk                 (clk),
          .rst_n               (rst_n),
          .ig_amo_attr_valid_i (ig_amo_attr_valid_i),
          .ig_amo_attr_trk_i   (ig_amo_attr_trk_i),
          .ig_amo_attr_i       (ig_amo_attr_i),
          .dt_amo_exp_set_i    (dt_amo_exp_set),
          .dt_amo_exp_trk_i    (trk_djob_i[DJF_TRK_LSB+:TRK_W]),
          .dt_amo_exp_clear_i  (dt_amo_in_clear),
          .dt_amo_exp_o        (dt_amo_exp),
          .dt_amo_look_id_i    (dt_in_in_trk),
          .dt_amo_look_valid_o (dt_amo_look_valid),
          .dt_amo_opnd_valid_i (dt_amo_opnd_valid),
          .dt_amo_opnd_trk_i   (dt_i_trk),
          .dt_amo_opnd_i       (dt_i_data[AMO_DATA_W-1:0]),
          .dt_amo_look_trk_i   (dt_amo_look_trk),
          .am_look_beat_o      (am_look_beat),
          .dt_amo_issue_i      (dt_rd_issue && dt_rd_amo),
          .dt_amo_valid_s1_i   (dt_amo_s1),
          .dt_amo_job_s1_i     (dt_rd_job_s1_q),
          .dt_amo_beat_s1_i    (dt_rd_last_s1_q),
          .dt_amo_bank_s1_i    (dt_rd_bank_s1_q),
          .dt_amo_row_s1_i     (dt_rd_row_s1_q),
          .dt_amo_row_data_s2_i(dt_rd_row_data_s2),
          .dt_amo_push_o       (dt_amo_push),
          .dt_amo_flit_s3_o    (dt_amo_flit_s3),
          .dt_amo_valid_s5_o   (dt_amo_valid_s5),
          .dt_amo_fail_s5_o    (dt_amo_fail_s5),
          .dt_amo_bank_s5_o    (dt_amo_bank_s5),
          .dt_amo_row_s5_o     (dt_amo_row_s5),
          .dt_amo_row_data_s5_o(dt_amo_row_data_s5),
          .dt_amo_done_ok_o    (dt_amo_done_ok),
          .dt_amo_done_valid_o (dt_done_valid[3]),
          .dt_amo_done_ready_i (dt_done_grant[3]),
          .dt_amo_done_o       (dt_done_data[3*DDONE_W+:DDONE_W]),
          .dt_amo_done_space_o (dt_amo_done_ready)
      );
    end else begin : g_no_amo
      wire dt_amo_unused;

      assign dt_amo_unused = ^{
        ig_amo_attr_valid_i,
        ig_amo_attr_trk_i,
        ig_amo_attr_i,
        dt_amo_exp_set,
        dt_amo_in_clear,
        dt_amo_look_trk,
        dt_amo_opnd_valid,
        dt_i_trk,
        dt_done_grant[3]
      };
      assign dt_amo_look_valid = 1'b0;
      assign dt_amo_exp = {NUM_TRK{1'b0}};
      assign am_look_beat = 1'b0;
      assign dt_amo_push = 1'b0;
      assign dt_amo_flit_s3 = {DATO_FLIT_W{1'b0}};
      assign dt_amo_valid_s5 = 1'b0;
      assign dt_amo_fail_s5 = 1'b0;
      assign dt_amo_bank_s5 = {BANK_W{1'b0}};
      assign dt_amo_row_s5 = {ROW_ADDR_W{1'b0}};
      assign dt_amo_row_data_s5 = {ROW_W{1'b0}};
      assign dt_amo_done_ok = 1'b1;
      assign dt_amo_done_ready = 1'b1;
      assign dt_done_valid[3] = 1'b0;
      assign dt_done_data[3*DDONE_W+:DDONE_W] = {DDONE_W{1'b0}};
    end
  endgenerate

  assign dt_amo_write = dt_amo_valid_s5 && !dt_amo_fail_s5;
  assign dt_second_row = dt_amo_write ? dt_amo_row_s5 : dt_i_row;

  // Send hit data, old values and fill data out, hits first
  assign dt_out_push = dt_rd_hart_push || dt_amo_push || dt_f_out_push;
  assign dt_out_flit = dt_rd_hart_push ? dt_rd_flit_s2 : (dt_amo_push ? dt_amo_flit_s3 : dt_f_flit);

  // Pass a flit straight to the DAT out register when the queue is empty
  assign dt_out_empty = (dt_out_count == {OUT_COUNT_W{1'b0}});
  assign dt_out_bypass = dt_out_push && dt_out_empty && ig_dato_ready_i;
  assign dt_dato_valid_o = dt_out_q_valid || (dt_out_push && dt_out_empty);
  assign dt_dato_flit_o = dt_out_q_valid ? dt_out_q_flit : dt_out_flit;

  apl_fifo #(
      .WIDTH(DATO_FLIT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (dt_out_push && !dt_out_bypass),
      .in_ready_o (dt_out_ready),
      .in_data_i  (dt_out_flit),
      .out_valid_o(dt_out_q_valid),
      .out_ready_i(ig_dato_ready_i),
      .out_data_o (dt_out_q_flit),
      .count_o    (dt_out_count)
  );

  // Write the writeback port, victim reads first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_wbb_valid_q <= 1'b0;
    end else begin
      dt_wbb_valid_q <= dt_rd_wbb_write || dt_i_wbb_write;
    end
  end

  always @(posedge clk) begin
    if (dt_rd_wbb_write) begin
      dt_wbb_q[WBF_WBB_LSB+:WBB_W] <= dt_rd_job_s2_q[DJF_WBB_LSB+:WBB_W];
      dt_wbb_q[WBF_BEAT_LSB+:BEAT_W] <= dt_rd_last_s2_q;
      dt_wbb_q[WBF_POISON_LSB] <= dt_rd_job_err_s2 || dt_rd_double_s2;
      dt_wbb_q[WBF_DATA_LSB+:DATA_W] <= dt_rd_data_s2;
    end else if (dt_i_wbb_write) begin
      dt_wbb_q[WBF_WBB_LSB+:WBB_W] <= dt_i_wbb;
      dt_wbb_q[WBF_BEAT_LSB+:BEAT_W] <= dt_i_last;
      dt_wbb_q[WBF_POISON_LSB] <= 1'b0;
      dt_wbb_q[WBF_DATA_LSB+:DATA_W] <= dt_i_data;
    end
  end

  assign dt_wbb_valid_o = dt_wbb_valid_q;
  assign dt_wbb_o = dt_wbb_q;

  // Queue completions per source and send one a cycle in turn
  apl_fifo #(
      .WIDTH(DDONE_W),
      .DEPTH(RD_DONE_DEPTH)
  ) u_rd_done_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (dt_rd_valid_s2_q && dt_rd_last_s2_q && !dt_rd_amo_s2_q),
      .in_ready_o (dt_rd_done_ready),
      .in_data_i  (dt_rd_done_s2),
      .out_valid_o(dt_done_valid[0]),
      .out_ready_i(dt_done_grant[0]),
      .out_data_o (dt_done_data[0*DDONE_W+:DDONE_W]),
      .count_o    (dt_rd_done_count)
  );

  apl_fifo #(
      .WIDTH(DDONE_W),
      .DEPTH(WR_DONE_DEPTH)
  ) u_fill_done_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (dt_fill_done_push),
      .in_ready_o (dt_fill_done_ready),
      .in_data_i  (dt_fill_done),
      .out_valid_o(dt_done_valid[1]),
      .out_ready_i(dt_done_grant[1]),
      .out_data_o (dt_done_data[1*DDONE_W+:DDONE_W]),
      .count_o    (dt_fill_done_count)
  );

  apl_fifo #(
      .WIDTH(DDONE_W),
      .DEPTH(WR_DONE_DEPTH)
  ) u_in_done_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (dt_in_done_push),
      .in_ready_o (dt_in_done_ready),
      .in_data_i  (dt_in_done),
      .out_valid_o(dt_done_valid[2]),
      .out_ready_i(dt_done_grant[2]),
      .out_data_o (dt_done_data[2*DDONE_W+:DDONE_W]),
      .count_o    (dt_in_done_count)
  );

  apl_rr_arb #(
      .NUM_REQ(DONE_SOURCES)
  ) u_done_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (dt_done_valid),
      .accept_i     (dt_done_any),
      .grant_o      (dt_done_grant),
      .grant_index_o(dt_done_index),
      .grant_valid_o(dt_done_any)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_ddone_valid_q <= 1'b0;
    end else begin
      dt_ddone_valid_q <= dt_done_any;
    end
  end

  assign dt_done_pad = {{(((1 << DONE_INDEX_W) - DONE_SOURCES) * DDONE_W) {1'b0}}, dt_done_data};

  always @(posedge clk) begin
    if (dt_done_any) begin
      dt_ddone_q <= dt_done_pad[dt_done_index*DDONE_W+:DDONE_W];
    end
  end

  assign dt_ddone_valid_o = dt_ddone_valid_q;
  assign dt_ddone_o = dt_ddone_q;

  // Count a busy cycle for every beat moved
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_busy_q <= 1'b0;
    end else begin
      dt_busy_q <= dt_rd_issue || dt_f_go || dt_i_go || dt_amo_write;
    end
  end

  assign dt_busy_o = dt_busy_q;

endmodule
