// Jobs of an active tracker

module apl_trk_flow_jobs #(
    parameter integer ENTRY  = 0,
    parameter integer AMO_EN = 1
) (
    trk_active_i,
    fl_need_i,
    fl_load_i,
    fl_seen_i,
    fl_need_drop_i,
    fl_way_i,
    fl_grant_i,
    fl_err_i,
    fl_wbb_i,
    fl_deposit_i,
    fl_wb_i,
    fl_vic_dirty_i,
    fl_snp_op_i,
    fl_snp_harts_i,
    fl_target_i,
    fl_amo_i,
    trk_operand_i,
    trk_hart_i,
    trk_txn_i,
    trk_line_i,
    trk_rspo_req_o,
    trk_rspo_o,
    trk_rspo_load_i,
    trk_snp_req_o,
    trk_snp_o,
    trk_snp_load_i,
    trk_djob_req_o,
    trk_djob_o,
    trk_djob_load_i,
    trk_mjob_req_o,
    trk_mjob_o,
    trk_mjob_load_i,
    fl_load_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_flow.vh"

  localparam [TRK_W-1:0] SELF = ENTRY[TRK_W-1:0];

  // Data job choices
  localparam integer DSEL_W = 3;
  localparam [DSEL_W-1:0] DSEL_EXP_ARRAY = 3'd0;
  localparam [DSEL_W-1:0] DSEL_EXP_FILL = 3'd1;
  localparam [DSEL_W-1:0] DSEL_RD_HART = 3'd2;
  localparam [DSEL_W-1:0] DSEL_RD_WBB = 3'd3;
  localparam [DSEL_W-1:0] DSEL_DROP_ARRAY = 3'd4;
  localparam [DSEL_W-1:0] DSEL_AMO = 3'd5;

  // Memory job choices
  localparam integer MSEL_W = 2;
  localparam [MSEL_W-1:0] MSEL_CANCEL = 2'd0;
  localparam [MSEL_W-1:0] MSEL_READ = 2'd1;
  localparam [MSEL_W-1:0] MSEL_FLUSH = 2'd2;

  // Step vectors, of which the jobs read only some steps, and the plan
  input wire trk_active_i;
  input wire [NEED_W-1:0] fl_need_i;
  input wire [LOAD_W-1:0] fl_load_i;
  input wire [SEEN_W-1:0] fl_seen_i;
  input wire fl_need_drop_i;
  input wire [WAY_W-1:0] fl_way_i;
  input wire [GRANT_W-1:0] fl_grant_i;
  input wire fl_err_i;
  input wire [WBB_W-1:0] fl_wbb_i;
  input wire fl_deposit_i;
  input wire fl_wb_i;
  input wire fl_vic_dirty_i;
  input wire [SNP_OP_W-1:0] fl_snp_op_i;
  input wire [NUM_HARTS-1:0] fl_snp_harts_i;
  input wire [HART_W-1:0] fl_target_i;
  input wire fl_amo_i;
  input wire trk_operand_i;
  input wire [HART_W-1:0] trk_hart_i;
  input wire [TXN_W-1:0] trk_txn_i;
  input wire [LINE_W-1:0] trk_line_i;

  // Issue ports
  output wire trk_rspo_req_o;
  output reg [RSPO_FLIT_W-1:0] trk_rspo_o;
  input wire trk_rspo_load_i;
  output wire trk_snp_req_o;
  output reg [SJOB_W-1:0] trk_snp_o;
  input wire trk_snp_load_i;
  output wire trk_djob_req_o;
  output reg [DJOB_W-1:0] trk_djob_o;
  input wire trk_djob_load_i;
  output wire trk_mjob_req_o;
  output reg [MJOB_W-1:0] trk_mjob_o;
  input wire trk_mjob_load_i;

  // Jobs loaded in this cycle
  output reg [LOAD_W-1:0] fl_load_o;

  wire fl_snoop_ok;
  wire fl_want_exp_array;
  wire fl_want_exp_fill;
  wire fl_want_drop;
  wire fl_want_rd_hart;
  wire fl_want_rd_wbb;
  wire fl_line_in;
  wire fl_want_amo;
  reg [DSEL_W-1:0] fl_dsel;
  wire fl_want_pull;
  wire fl_want_comp;
  wire fl_want_snp;
  wire fl_want_cancel;
  wire fl_want_read;
  wire fl_want_flush;
  reg [MSEL_W-1:0] fl_msel;
  wire fl_flush_ok;
  wire fl_offer_data;


  // Choose the data job. An expectation is loaded ahead of the data it covers, and a read
  // waits until the snoops have answered.
  assign fl_snoop_ok = !fl_need_i[NEED_SNP] || fl_seen_i[SEEN_SNP];
  assign fl_want_exp_array = fl_need_i[NEED_EXP_ARRAY] && !fl_load_i[LOAD_EXP_ARRAY];
  assign fl_want_exp_fill = fl_need_i[NEED_EXP_FILL] && !fl_load_i[LOAD_EXP_FILL];
  assign fl_want_drop = fl_need_drop_i && !fl_load_i[LOAD_DROP] &&
      (!fl_need_i[NEED_EXP_FILL] || fl_seen_i[SEEN_EXP_FILL]);

  assign fl_want_rd_hart = fl_need_i[NEED_RD_HART] && !fl_load_i[LOAD_RD_HART] && fl_snoop_ok &&
      (!fl_need_drop_i || fl_load_i[LOAD_DROP]);
  assign fl_want_rd_wbb = fl_need_i[NEED_RD_WBB] && !fl_load_i[LOAD_RD_WBB] && fl_snoop_ok &&
      (!fl_need_drop_i || fl_load_i[LOAD_DROP]) &&
      (!fl_deposit_i || fl_seen_i[SEEN_LANDED]);

  // Atomic job once the operand is stored and the line is in the slice with no holder left
  assign fl_line_in = fl_snoop_ok && (!fl_need_i[NEED_EXP_FILL] || fl_seen_i[SEEN_FILL]) &&
      (!fl_need_i[NEED_EXP_ARRAY] || fl_seen_i[SEEN_EXP_ARRAY]) &&
      (!(fl_deposit_i && fl_seen_i[SEEN_SNP_DATA]) || fl_seen_i[SEEN_LANDED]) &&
      (!fl_need_drop_i || fl_seen_i[SEEN_DROP]);
  generate
    if (AMO_EN != 0) begin : g_atomic
      assign fl_want_amo = fl_need_i[NEED_AMO] && !fl_load_i[LOAD_AMO] && trk_operand_i && fl_line_in;
    end else begin : g_no_atomic
      // Without atomics, the operand and the line's arrival go unread
      wire atomic_unused;
      assign atomic_unused = ^{trk_operand_i, fl_line_in};
      assign fl_want_amo   = 1'b0;
    end
  endgenerate

  always @* begin
    if (fl_want_exp_array) begin
      fl_dsel = DSEL_EXP_ARRAY;
    end else if (fl_want_exp_fill) begin
      fl_dsel = DSEL_EXP_FILL;
    end else if (fl_want_drop) begin
      fl_dsel = DSEL_DROP_ARRAY;
    end else if (fl_want_rd_hart) begin
      fl_dsel = DSEL_RD_HART;
    end else if (fl_want_amo) begin
      fl_dsel = DSEL_AMO;
    end else begin
      fl_dsel = DSEL_RD_WBB;
    end
  end

  assign trk_djob_req_o = trk_active_i &&
      (fl_want_exp_array || fl_want_exp_fill || fl_want_drop || fl_want_rd_hart || fl_want_rd_wbb ||
       fl_want_amo);

  // The data of an accepted offer goes to the target with transaction 0
  assign fl_offer_data = fl_seen_i[SEEN_ACCEPT];

  always @* begin
    trk_djob_o = {DJOB_W{1'b0}};
    trk_djob_o[DJF_TRK_LSB+:TRK_W] = SELF;
    trk_djob_o[DJF_LINE_LSB+:LINE_W] = trk_line_i;
    trk_djob_o[DJF_WAY_LSB+:WAY_W] = fl_way_i;
    trk_djob_o[DJF_HART_LSB+:HART_W] = fl_offer_data ? fl_target_i : trk_hart_i;
    trk_djob_o[DJF_TXN_LSB+:TXN_W] = fl_offer_data ? {TXN_W{1'b0}} : trk_txn_i;
    trk_djob_o[DJF_GRANT_LSB+:GRANT_W] = fl_grant_i;
    trk_djob_o[DJF_WBB_LSB+:WBB_W] = fl_wbb_i;
    case (fl_dsel)
      DSEL_EXP_ARRAY: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_EXP_ARRAY;
        trk_djob_o[DJF_TO_ARRAY_LSB] = 1'b1;
        trk_djob_o[DJF_PULL_LSB] = fl_need_i[NEED_PULL];
      end
      DSEL_EXP_FILL: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_EXP_FILL;
        trk_djob_o[DJF_TO_HART_LSB] = !fl_amo_i;
        trk_djob_o[DJF_TO_ARRAY_LSB] = 1'b1;
      end
      DSEL_DROP_ARRAY: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_DROP_ARRAY;
      end
      DSEL_RD_HART: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_RD_HART;
        trk_djob_o[DJF_ERR_LSB] = fl_err_i;
        trk_djob_o[DJF_TO_HART_LSB] = 1'b1;
      end
      DSEL_AMO: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_AMO;
        trk_djob_o[DJF_ERR_LSB] = fl_err_i;
      end
      default: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_RD_WBB;
      end
    endcase
  end

  // Snoop job once the expected data is registered. The victim's back-invalidation uses the
  // tracker's collection row too, so a relocating stash snoops after it.
  assign fl_want_snp = fl_need_i[NEED_SNP] && !fl_load_i[LOAD_SNP] &&
      (!fl_need_i[NEED_EXP_ARRAY] || fl_seen_i[SEEN_EXP_ARRAY]) &&
      (!fl_need_i[NEED_VIC] || fl_seen_i[SEEN_VIC]);
  assign trk_snp_req_o = trk_active_i && fl_want_snp;

  always @* begin
    trk_snp_o = {SJOB_W{1'b0}};
    trk_snp_o[SJF_TRK_LSB+:TRK_W] = SELF;
    trk_snp_o[SJF_OP_LSB+:SNP_OP_W] = fl_snp_op_i;
    trk_snp_o[SJF_LINE_LSB+:LINE_W] = trk_line_i;
    trk_snp_o[SJF_HARTS_LSB+:NUM_HARTS] = fl_snp_harts_i;
    trk_snp_o[SJF_FWD_HART_LSB+:HART_W] = trk_hart_i;
    trk_snp_o[SJF_FWD_TXN_LSB+:TXN_W] = trk_txn_i;
  end

  // DataPull once the write data is registered and a dirty victim has left its way, Comp once
  // everything it covers is over
  assign fl_want_pull = fl_need_i[NEED_PULL] && !fl_load_i[LOAD_PULL] &&
      fl_seen_i[SEEN_EXP_ARRAY] && (!fl_vic_dirty_i || fl_seen_i[SEEN_SAFE]);
  assign fl_want_comp = fl_need_i[NEED_COMP] && !fl_load_i[LOAD_COMP] && fl_snoop_ok &&
      (!fl_need_drop_i || fl_seen_i[SEEN_DROP]) &&
      (!fl_need_i[NEED_PULL] || (fl_load_i[LOAD_PULL] && fl_seen_i[SEEN_LANDED])) &&
      (!fl_need_i[NEED_FLUSH] || fl_seen_i[SEEN_FLUSH]);
  assign trk_rspo_req_o = trk_active_i && (fl_want_pull || fl_want_comp);

  always @* begin
    trk_rspo_o = {RSPO_FLIT_W{1'b0}};
    trk_rspo_o[RSPOF_OP_LSB+:RSPO_OP_W] = (trk_active_i && fl_want_pull) ? RSPO_DATA_PULL : RSPO_COMP;
    trk_rspo_o[RSPOF_HART_LSB+:HART_W] = trk_hart_i;
    trk_rspo_o[RSPOF_TXN_LSB+:TXN_W] = trk_txn_i;
    trk_rspo_o[RSPOF_TRK_LSB+:TRK_W] = SELF;
    trk_rspo_o[RSPOF_GRANT_LSB+:GRANT_W] = fl_grant_i;
    trk_rspo_o[RSPOF_ERR_LSB] = fl_err_i;
  end

  // Choose the memory job. The flush wait waits until a clean write is in the buffer. The read
  // goes from the start, also beside a dirty victim, because the data array holds fill beats
  // that arrive ahead of their expectation or of the victim's read-out.
  assign fl_flush_ok = !fl_wb_i || (fl_deposit_i ? (fl_seen_i[SEEN_SNP] &&
      (fl_seen_i[SEEN_SNP_DATA] ? fl_seen_i[SEEN_RD_WBB] : fl_load_i[LOAD_CANCEL])) :
      fl_seen_i[SEEN_RD_WBB]);
  assign fl_want_cancel = fl_need_i[NEED_CANCEL] && !fl_load_i[LOAD_CANCEL];
  assign fl_want_read = fl_need_i[NEED_READ] && !fl_load_i[LOAD_READ];
  assign fl_want_flush = fl_need_i[NEED_FLUSH] && !fl_load_i[LOAD_FLUSH] && fl_flush_ok;

  always @* begin
    if (fl_want_cancel) begin
      fl_msel = MSEL_CANCEL;
    end else if (fl_want_read) begin
      fl_msel = MSEL_READ;
    end else begin
      fl_msel = MSEL_FLUSH;
    end
  end

  assign trk_mjob_req_o = trk_active_i && (fl_want_cancel || fl_want_read || fl_want_flush);

  always @* begin
    trk_mjob_o = {MJOB_W{1'b0}};
    trk_mjob_o[MJF_TRK_LSB+:TRK_W] = SELF;
    trk_mjob_o[MJF_LINE_LSB+:LINE_W] = trk_line_i;
    trk_mjob_o[MJF_WBB_LSB+:WBB_W] = fl_wbb_i;
    case (fl_msel)
      MSEL_CANCEL: trk_mjob_o[MJF_KIND_LSB+:MJK_W] = MJK_CANCEL;
      MSEL_READ: trk_mjob_o[MJF_KIND_LSB+:MJK_W] = MJK_READ;
      default: trk_mjob_o[MJF_KIND_LSB+:MJK_W] = MJK_FLUSH_WAIT;
    endcase
  end

  // Report the jobs that the issue ports took
  always @* begin
    fl_load_o = {LOAD_W{1'b0}};
    fl_load_o[LOAD_EXP_ARRAY] = trk_djob_load_i && (fl_dsel == DSEL_EXP_ARRAY);
    fl_load_o[LOAD_EXP_FILL] = trk_djob_load_i && (fl_dsel == DSEL_EXP_FILL);
    fl_load_o[LOAD_DROP] = trk_djob_load_i && (fl_dsel == DSEL_DROP_ARRAY);
    fl_load_o[LOAD_RD_HART] = trk_djob_load_i && (fl_dsel == DSEL_RD_HART);
    fl_load_o[LOAD_RD_WBB] = trk_djob_load_i && (fl_dsel == DSEL_RD_WBB);
    fl_load_o[LOAD_AMO] = trk_djob_load_i && (fl_dsel == DSEL_AMO);
    fl_load_o[LOAD_SNP] = trk_snp_load_i;
    fl_load_o[LOAD_PULL] = trk_rspo_load_i && fl_want_pull;
    fl_load_o[LOAD_COMP] = trk_rspo_load_i && !fl_want_pull;
    fl_load_o[LOAD_CANCEL] = trk_mjob_load_i && (fl_msel == MSEL_CANCEL);
    fl_load_o[LOAD_READ] = trk_mjob_load_i && (fl_msel == MSEL_READ);
    fl_load_o[LOAD_FLUSH] = trk_mjob_load_i && (fl_msel == MSEL_FLUSH);
  end

endmodule
