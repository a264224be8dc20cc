// Steps of an active tracker

module apl_trk_flow #(
    parameter integer ENTRY = 0
) (
    clk,
    rst_n,
    trk_plan_i,
    trk_active_i,
    trk_updated_i,
    tp_start_i,
    trk_hart_i,
    trk_txn_i,
    trk_line_i,
    trk_ack_i,
    trk_sdone_i,
    hm_sdone_i,
    trk_ddone_i,
    dt_ddone_i,
    trk_mdone_i,
    mem_mdone_i,
    trk_edone_i,
    trk_edone_kind_i,
    trk_dirupd_req_o,
    trk_dirupd_load_i,
    trk_way_o,
    trk_dstate_o,
    trk_dsharers_o,
    trk_rspo_req_o,
    trk_rspo_o,
    trk_rspo_load_i,
    trk_snp_req_o,
    trk_snp_o,
    trk_snp_load_i,
    trk_djob_req_o,
    trk_djob_o,
    trk_djob_load_i,
    trk_djob_sent_i,
    trk_mjob_req_o,
    trk_mjob_o,
    trk_mjob_load_i,
    trk_finished_o,
    trk_updating_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam [TRK_W-1:0] SELF = ENTRY[TRK_W-1:0];

  // Data job choices
  localparam integer DSEL_W = 3;
  localparam [DSEL_W-1:0] DSEL_EXP_ARRAY = 3'd0;
  localparam [DSEL_W-1:0] DSEL_EXP_FILL = 3'd1;
  localparam [DSEL_W-1:0] DSEL_RD_HART = 3'd2;
  localparam [DSEL_W-1:0] DSEL_RD_WBB = 3'd3;
  localparam [DSEL_W-1:0] DSEL_DROP_ARRAY = 3'd4;

  // Memory job choices
  localparam integer MSEL_W = 2;
  localparam [MSEL_W-1:0] MSEL_CANCEL = 2'd0;
  localparam [MSEL_W-1:0] MSEL_READ = 2'd1;
  localparam [MSEL_W-1:0] MSEL_FLUSH = 2'd2;

  input wire clk;
  input wire rst_n;

  // Start with a plan, and the tracker's own state
  input wire trk_plan_i;
  input wire trk_active_i;
  input wire trk_updated_i;
  input wire [START_W-1:0] tp_start_i;
  input wire [HART_W-1:0] trk_hart_i;
  input wire [TXN_W-1:0] trk_txn_i;
  input wire [LINE_W-1:0] trk_line_i;

  // Completions
  input wire trk_ack_i;
  input wire trk_sdone_i;
  input wire [SDONE_W-1:0] hm_sdone_i;
  input wire trk_ddone_i;
  input wire [DDONE_W-1:0] dt_ddone_i;
  input wire trk_mdone_i;
  input wire [MDONE_W-1:0] mem_mdone_i;
  input wire trk_edone_i;
  input wire [EDK_W-1:0] trk_edone_kind_i;

  // Requests onto the issue ports
  output wire trk_dirupd_req_o;
  input wire trk_dirupd_load_i;
  output wire [WAY_W-1:0] trk_way_o;
  output wire [HST_W-1:0] trk_dstate_o;
  output wire [NUM_HARTS-1:0] trk_dsharers_o;
  output wire trk_rspo_req_o;
  output reg [RSPO_FLIT_W-1:0] trk_rspo_o;
  input wire trk_rspo_load_i;
  output wire trk_snp_req_o;
  output reg [SJOB_W-1:0] trk_snp_o;
  input wire trk_snp_load_i;
  output wire trk_djob_req_o;
  output reg [DJOB_W-1:0] trk_djob_o;
  input wire trk_djob_load_i;
  input wire trk_djob_sent_i;
  output wire trk_mjob_req_o;
  output reg [MJOB_W-1:0] trk_mjob_o;
  input wire trk_mjob_load_i;

  // Every step over, and a directory update outstanding
  output wire trk_finished_o;
  output wire trk_updating_o;

  // Plan of the active flow
  reg [WAY_W-1:0] fl_way_q;
  reg [HST_W-1:0] fl_nstate_q;
  reg [NUM_HARTS-1:0] fl_nsharers_q;
  reg [SNP_OP_W-1:0] fl_snp_op_q;
  reg [NUM_HARTS-1:0] fl_snp_harts_q;
  reg [GRANT_W-1:0] fl_grant_q;
  reg fl_err_q;
  reg [WBB_W-1:0] fl_wbb_q;
  reg fl_deposit_q;
  reg fl_wb_q;
  reg fl_vic_dirty_q;

  // Steps needed
  reg fl_need_exp_array_q;
  reg fl_need_exp_fill_q;
  reg fl_need_snp_q;
  reg fl_need_pull_q;
  reg fl_need_read_q;
  reg fl_need_rd_hart_q;
  reg fl_need_comp_q;
  reg fl_need_rd_wbb_q;
  reg fl_need_cancel_q;
  reg fl_need_flush_q;
  reg fl_need_dirupd_q;
  reg fl_need_ack_q;
  reg fl_need_vic_q;

  // Steps taken and completions seen
  reg fl_exp_array_load_q;
  reg fl_exp_array_sent_q;
  reg fl_exp_fill_load_q;
  reg fl_exp_fill_sent_q;
  reg fl_drop_load_q;
  reg fl_drop_sent_q;
  reg fl_snp_load_q;
  reg fl_snp_done_q;
  reg fl_snp_data_q;
  reg fl_pull_load_q;
  reg fl_landed_q;
  reg fl_read_load_q;
  reg fl_fill_done_q;
  reg fl_rd_hart_load_q;
  reg fl_rd_hart_done_q;
  reg fl_comp_load_q;
  reg fl_rd_wbb_load_q;
  reg fl_rd_wbb_done_q;
  reg fl_cancel_load_q;
  reg fl_flush_load_q;
  reg fl_flush_done_q;
  reg fl_dirupd_load_q;
  reg fl_dirupd_done_q;
  reg fl_ack_done_q;
  reg fl_safe_q;
  reg fl_vic_done_q;


  wire fl_snoop_ok;

  wire [DJK_W-1:0] fl_ddone_kind;
  wire fl_ddone_err;
  wire fl_sdone_fwd;
  wire fl_sdone_data;
  wire [NUM_HARTS-1:0] fl_sdone_imask;
  wire fl_fwd_snoop;
  wire fl_no_copy;
  reg [HST_W-1:0] fl_out_state;
  reg [NUM_HARTS-1:0] fl_out_sharers;
  wire fl_out_changed;

  wire fl_want_exp_array;
  wire fl_want_exp_fill;
  wire fl_need_drop;
  wire fl_want_drop;
  wire fl_want_rd_hart;
  wire fl_want_rd_wbb;
  reg [DSEL_W-1:0] fl_dsel;
  wire fl_want_pull;
  wire fl_want_comp;
  wire fl_want_snp;
  wire fl_want_cancel;
  wire fl_want_read;
  wire fl_want_flush;
  reg [MSEL_W-1:0] fl_msel;
  wire fl_flush_ok;
  wire fl_want_dirupd;
  wire fl_finished;
  wire fl_dj_load_exp_array;
  wire fl_dj_load_exp_fill;
  wire fl_dj_load_rd_hart;
  wire fl_dj_load_rd_wbb;
  wire fl_dj_load_drop;


  // Decode completions
  assign fl_ddone_kind = dt_ddone_i[DDF_KIND_LSB+:DJK_W];
  assign fl_ddone_err = dt_ddone_i[DDF_ERR_LSB];
  assign fl_sdone_fwd = hm_sdone_i[SDF_FWD_LSB];
  assign fl_sdone_data = hm_sdone_i[SDF_DATA_LSB];
  assign fl_sdone_imask = hm_sdone_i[SDF_IMASK_LSB+:NUM_HARTS];


  // Work out the row when snoop answers differ from the plan. A forward that found no copy
  // leaves the requester alone in E, and a hart that answered I leaves the sharers.
  assign fl_fwd_snoop = (fl_snp_op_q == SNP_SHARED_FWD) || (fl_snp_op_q == SNP_UNIQUE_FWD);
  assign fl_no_copy = fl_fwd_snoop && !fl_sdone_fwd;

  always @* begin
    fl_out_state   = fl_nstate_q;
    fl_out_sharers = fl_nsharers_q & ~fl_sdone_imask;
    if ((fl_snp_op_q == SNP_SHARED_FWD) && !fl_sdone_fwd) begin
      fl_out_state   = HST_E;
      fl_out_sharers = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << trk_hart_i;
    end else if ((fl_nstate_q == HST_O) && (fl_out_sharers == {NUM_HARTS{1'b0}})) begin
      fl_out_state = HST_M;
    end
  end

  assign fl_out_changed = (fl_nstate_q != HST_I) &&
      ((fl_out_state != fl_nstate_q) || (fl_out_sharers != fl_nsharers_q));


  // Record the plan at a start, and the outcome as it arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_way_q <= {WAY_W{1'b0}};
      fl_nstate_q <= HST_I;
      fl_nsharers_q <= {NUM_HARTS{1'b0}};
      fl_snp_op_q <= SNP_INVALID;
      fl_snp_harts_q <= {NUM_HARTS{1'b0}};
      fl_grant_q <= GRANT_NONE;
      fl_err_q <= 1'b0;
      fl_wbb_q <= {WBB_W{1'b0}};
      fl_deposit_q <= 1'b0;
      fl_wb_q <= 1'b0;
      fl_vic_dirty_q <= 1'b0;
    end else if (trk_plan_i) begin
      fl_way_q <= tp_start_i[STF_WAY_LSB+:WAY_W];
      fl_nstate_q <= tp_start_i[STF_NSTATE_LSB+:HST_W];
      fl_nsharers_q <= tp_start_i[STF_NSHARERS_LSB+:NUM_HARTS];
      fl_snp_op_q <= tp_start_i[STF_SNP_OP_LSB+:SNP_OP_W];
      fl_snp_harts_q <= tp_start_i[STF_SNP_HARTS_LSB+:NUM_HARTS];
      fl_grant_q <= tp_start_i[STF_GRANT_LSB+:GRANT_W];
      fl_err_q <= tp_start_i[STF_ERR_LSB];
      fl_wbb_q <= tp_start_i[STF_WBB_LSB+:WBB_W];
      fl_deposit_q <= tp_start_i[STF_DEPOSIT_LSB];
      fl_wb_q <= tp_start_i[STF_WB_LSB] && tp_start_i[STF_WBB_VALID_LSB];
      fl_vic_dirty_q <= tp_start_i[STF_VIC_VALID_LSB] &&
          ((tp_start_i[STF_VIC_STATE_LSB+:HST_W] == HST_M) ||
           (tp_start_i[STF_VIC_STATE_LSB+:HST_W] == HST_O));
    end else if (trk_active_i) begin
      if (trk_sdone_i && fl_need_snp_q) begin
        fl_nstate_q   <= fl_out_state;
        fl_nsharers_q <= fl_out_sharers;
        if (fl_no_copy) begin
          fl_grant_q <= GRANT_E;
        end
      end else if (trk_ddone_i && (fl_ddone_kind == DJK_EXP_FILL) && fl_ddone_err) begin
        fl_nstate_q   <= HST_I;
        fl_nsharers_q <= {NUM_HARTS{1'b0}};
      end
      if (trk_mdone_i && fl_flush_load_q && mem_mdone_i[MDF_ERR_LSB]) begin
        fl_err_q <= 1'b1;
      end
    end
  end


  // Steps needed, from the plan and from the snoop and fill outcomes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_need_exp_array_q <= 1'b0;
      fl_need_exp_fill_q <= 1'b0;
      fl_need_snp_q <= 1'b0;
      fl_need_pull_q <= 1'b0;
      fl_need_read_q <= 1'b0;
      fl_need_rd_hart_q <= 1'b0;
      fl_need_comp_q <= 1'b0;
      fl_need_rd_wbb_q <= 1'b0;
      fl_need_cancel_q <= 1'b0;
      fl_need_flush_q <= 1'b0;
      fl_need_dirupd_q <= 1'b0;
      fl_need_ack_q <= 1'b0;
      fl_need_vic_q <= 1'b0;
    end else if (trk_plan_i) begin
      fl_need_exp_array_q <= tp_start_i[STF_DEPOSIT_LSB] || tp_start_i[STF_PULL_LSB];
      fl_need_exp_fill_q <= (tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_MEM);
      fl_need_snp_q <= tp_start_i[STF_SNP_VALID_LSB];
      fl_need_pull_q <= tp_start_i[STF_PULL_LSB];
      fl_need_read_q <= (tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_MEM);
      fl_need_rd_hart_q <= (tp_start_i[STF_RESP_LSB+:RK_W] == RK_COMP_DATA) &&
          ((tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_ARRAY) ||
           (tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_NONE));
      fl_need_comp_q <= (tp_start_i[STF_RESP_LSB+:RK_W] == RK_COMP);
      fl_need_rd_wbb_q <= tp_start_i[STF_WB_LSB] && tp_start_i[STF_WBB_VALID_LSB] &&
          !tp_start_i[STF_DEPOSIT_LSB];
      fl_need_cancel_q <= 1'b0;
      fl_need_flush_q <= tp_start_i[STF_WB_LSB] || tp_start_i[STF_FLUSH_WAIT_LSB];
      fl_need_dirupd_q <= 1'b0;
      fl_need_ack_q <= tp_start_i[STF_ACK_LSB];
      fl_need_vic_q <= tp_start_i[STF_VIC_VALID_LSB];
    end else if (trk_active_i) begin
      if (trk_sdone_i && fl_need_snp_q) begin
        if (fl_no_copy) begin
          fl_need_rd_hart_q <= 1'b1;
        end
        if (fl_wb_q && fl_deposit_q) begin
          fl_need_rd_wbb_q <= fl_sdone_data;
          fl_need_cancel_q <= !fl_sdone_data;
        end
        if (fl_out_changed) begin
          fl_need_dirupd_q <= 1'b1;
        end
      end
      if (trk_ddone_i && (fl_ddone_kind == DJK_EXP_FILL) && fl_ddone_err &&
          (fl_nstate_q != HST_I)) begin
        fl_need_dirupd_q <= 1'b1;
      end
    end
  end


  // Record what was sent and what came back
  assign fl_dj_load_exp_array = trk_djob_load_i && (fl_dsel == DSEL_EXP_ARRAY);
  assign fl_dj_load_exp_fill = trk_djob_load_i && (fl_dsel == DSEL_EXP_FILL);
  assign fl_dj_load_rd_hart = trk_djob_load_i && (fl_dsel == DSEL_RD_HART);
  assign fl_dj_load_rd_wbb = trk_djob_load_i && (fl_dsel == DSEL_RD_WBB);
  assign fl_dj_load_drop = trk_djob_load_i && (fl_dsel == DSEL_DROP_ARRAY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_exp_array_load_q <= 1'b0;
      fl_exp_array_sent_q <= 1'b0;
      fl_exp_fill_load_q <= 1'b0;
      fl_exp_fill_sent_q <= 1'b0;
      fl_drop_load_q <= 1'b0;
      fl_drop_sent_q <= 1'b0;
      fl_snp_load_q <= 1'b0;
      fl_snp_done_q <= 1'b0;
      fl_snp_data_q <= 1'b0;
      fl_pull_load_q <= 1'b0;
      fl_landed_q <= 1'b0;
      fl_read_load_q <= 1'b0;
      fl_fill_done_q <= 1'b0;
      fl_rd_hart_load_q <= 1'b0;
      fl_rd_hart_done_q <= 1'b0;
      fl_comp_load_q <= 1'b0;
      fl_rd_wbb_load_q <= 1'b0;
      fl_rd_wbb_done_q <= 1'b0;
      fl_cancel_load_q <= 1'b0;
      fl_flush_load_q <= 1'b0;
      fl_flush_done_q <= 1'b0;
      fl_dirupd_load_q <= 1'b0;
      fl_dirupd_done_q <= 1'b0;
      fl_ack_done_q <= 1'b0;
      fl_safe_q <= 1'b0;
      fl_vic_done_q <= 1'b0;
    end else if (trk_plan_i) begin
      fl_exp_array_load_q <= 1'b0;
      fl_exp_array_sent_q <= 1'b0;
      fl_exp_fill_load_q <= 1'b0;
      fl_exp_fill_sent_q <= 1'b0;
      fl_drop_load_q <= 1'b0;
      fl_drop_sent_q <= 1'b0;
      fl_snp_load_q <= 1'b0;
      fl_snp_done_q <= 1'b0;
      fl_snp_data_q <= 1'b0;
      fl_pull_load_q <= 1'b0;
      fl_landed_q <= 1'b0;
      fl_read_load_q <= 1'b0;
      fl_fill_done_q <= 1'b0;
      fl_rd_hart_load_q <= 1'b0;
      fl_rd_hart_done_q <= 1'b0;
      fl_comp_load_q <= 1'b0;
      fl_rd_wbb_load_q <= 1'b0;
      fl_rd_wbb_done_q <= 1'b0;
      fl_cancel_load_q <= 1'b0;
      fl_flush_load_q <= 1'b0;
      fl_flush_done_q <= 1'b0;
      fl_dirupd_load_q <= 1'b0;
      fl_dirupd_done_q <= 1'b0;
      fl_ack_done_q <= 1'b0;
      fl_safe_q <= 1'b0;
      fl_vic_done_q <= 1'b0;
    end else if (trk_active_i) begin
      // Jobs loaded into the issue ports
      if (fl_dj_load_exp_array) begin
        fl_exp_array_load_q <= 1'b1;
      end
      if (fl_dj_load_exp_fill) begin
        fl_exp_fill_load_q <= 1'b1;
      end
      if (fl_dj_load_rd_hart) begin
        fl_rd_hart_load_q <= 1'b1;
      end
      if (fl_dj_load_rd_wbb) begin
        fl_rd_wbb_load_q <= 1'b1;
      end
      if (fl_dj_load_drop) begin
        fl_drop_load_q <= 1'b1;
      end
      // An expectation is the first data job of a flow, so the first transfer after it is its own
      if (trk_djob_sent_i && fl_exp_array_load_q) begin
        fl_exp_array_sent_q <= 1'b1;
      end
      if (trk_djob_sent_i && fl_exp_fill_load_q) begin
        fl_exp_fill_sent_q <= 1'b1;
      end
      // A drop waits for the expectations, and reads wait for it, so nothing is ahead of it
      if (trk_djob_sent_i && fl_drop_load_q) begin
        fl_drop_sent_q <= 1'b1;
      end
      if (trk_snp_load_i) begin
        fl_snp_load_q <= 1'b1;
      end
      if (trk_rspo_load_i && fl_want_pull) begin
        fl_pull_load_q <= 1'b1;
      end
      if (trk_rspo_load_i && !fl_want_pull) begin
        fl_comp_load_q <= 1'b1;
      end
      if (trk_mjob_load_i && (fl_msel == MSEL_CANCEL)) begin
        fl_cancel_load_q <= 1'b1;
      end
      if (trk_mjob_load_i && (fl_msel == MSEL_READ)) begin
        fl_read_load_q <= 1'b1;
      end
      if (trk_mjob_load_i && (fl_msel == MSEL_FLUSH)) begin
        fl_flush_load_q <= 1'b1;
      end
      if (trk_dirupd_load_i) begin
        fl_dirupd_load_q <= 1'b1;
      end

      // Completions, taken by their kind and only for a step this tracker took
      if (trk_sdone_i && fl_need_snp_q) begin
        fl_snp_done_q <= 1'b1;
        fl_snp_data_q <= fl_sdone_data;
      end
      if (trk_ddone_i && (fl_ddone_kind == DJK_EXP_ARRAY) && fl_need_exp_array_q) begin
        fl_landed_q <= 1'b1;
      end
      if (trk_ddone_i && (fl_ddone_kind == DJK_EXP_FILL) && fl_need_exp_fill_q) begin
        fl_fill_done_q <= 1'b1;
      end
      if (trk_ddone_i && (fl_ddone_kind == DJK_RD_HART) && fl_rd_hart_load_q) begin
        fl_rd_hart_done_q <= 1'b1;
      end
      if (trk_ddone_i && (fl_ddone_kind == DJK_RD_WBB) && fl_rd_wbb_load_q) begin
        fl_rd_wbb_done_q <= 1'b1;
      end
      if (trk_mdone_i && fl_flush_load_q) begin
        fl_flush_done_q <= 1'b1;
      end
      if (trk_updated_i) begin
        fl_dirupd_done_q <= 1'b1;
      end
      if (trk_ack_i) begin
        fl_ack_done_q <= 1'b1;
      end
      if (trk_edone_i && (trk_edone_kind_i == EDK_SAFE)) begin
        fl_safe_q <= 1'b1;
      end
      if (trk_edone_i && (trk_edone_kind_i == EDK_DONE)) begin
        fl_vic_done_q <= 1'b1;
      end
    end
  end


  // Choose the data job: expectations before what they cover, reads once the snoops answered
  assign fl_snoop_ok = !fl_need_snp_q || fl_snp_done_q;
  assign fl_want_exp_array = fl_need_exp_array_q && !fl_exp_array_load_q;
  assign fl_want_exp_fill = fl_need_exp_fill_q && !fl_exp_fill_load_q;

  // Clear the deposit destination when the snoop brought no data, so no stale entry outlives
  // the flow. The tracker's next expectation would otherwise find it still registered.
  assign fl_need_drop = fl_deposit_q && !fl_need_pull_q && fl_snp_done_q && !fl_snp_data_q;
  assign fl_want_drop = fl_need_drop && !fl_drop_load_q &&
      (!fl_need_exp_fill_q || fl_exp_fill_sent_q);

  assign fl_want_rd_hart = fl_need_rd_hart_q && !fl_rd_hart_load_q && fl_snoop_ok &&
      (!fl_need_drop || fl_drop_load_q);
  assign fl_want_rd_wbb = fl_need_rd_wbb_q && !fl_rd_wbb_load_q && fl_snoop_ok &&
      (!fl_need_drop || fl_drop_load_q) &&
      (!fl_deposit_q || fl_landed_q);

  always @* begin
    if (fl_want_exp_array) begin
      fl_dsel = DSEL_EXP_ARRAY;
    end else if (fl_want_exp_fill) begin
      fl_dsel = DSEL_EXP_FILL;
    end else if (fl_want_drop) begin
      fl_dsel = DSEL_DROP_ARRAY;
    end else if (fl_want_rd_hart) begin
      fl_dsel = DSEL_RD_HART;
    end else begin
      fl_dsel = DSEL_RD_WBB;
    end
  end

  assign trk_djob_req_o = trk_active_i &&
      (fl_want_exp_array || fl_want_exp_fill || fl_want_drop || fl_want_rd_hart || fl_want_rd_wbb);

  always @* begin
    trk_djob_o = {DJOB_W{1'b0}};
    trk_djob_o[DJF_TRK_LSB+:TRK_W] = SELF;
    trk_djob_o[DJF_LINE_LSB+:LINE_W] = trk_line_i;
    trk_djob_o[DJF_WAY_LSB+:WAY_W] = fl_way_q;
    trk_djob_o[DJF_HART_LSB+:HART_W] = trk_hart_i;
    trk_djob_o[DJF_TXN_LSB+:TXN_W] = trk_txn_i;
    trk_djob_o[DJF_GRANT_LSB+:GRANT_W] = fl_grant_q;
    trk_djob_o[DJF_WBB_LSB+:WBB_W] = fl_wbb_q;
    case (fl_dsel)
      DSEL_EXP_ARRAY: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_EXP_ARRAY;
        trk_djob_o[DJF_TO_ARRAY_LSB] = 1'b1;
      end
      DSEL_EXP_FILL: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_EXP_FILL;
        trk_djob_o[DJF_TO_HART_LSB] = 1'b1;
        trk_djob_o[DJF_TO_ARRAY_LSB] = 1'b1;
      end
      DSEL_DROP_ARRAY: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_DROP_ARRAY;
      end
      DSEL_RD_HART: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_RD_HART;
        trk_djob_o[DJF_ERR_LSB] = fl_err_q;
        trk_djob_o[DJF_TO_HART_LSB] = 1'b1;
      end
      default: begin
        trk_djob_o[DJF_KIND_LSB+:DJK_W] = DJK_RD_WBB;
      end
    endcase
  end

  // Snoop job once the expected data is registered
  assign fl_want_snp = fl_need_snp_q && !fl_snp_load_q &&
      (!fl_need_exp_array_q || fl_exp_array_sent_q);
  assign trk_snp_req_o = trk_active_i && fl_want_snp;

  always @* begin
    trk_snp_o = {SJOB_W{1'b0}};
    trk_snp_o[SJF_TRK_LSB+:TRK_W] = SELF;
    trk_snp_o[SJF_OP_LSB+:SNP_OP_W] = fl_snp_op_q;
    trk_snp_o[SJF_LINE_LSB+:LINE_W] = trk_line_i;
    trk_snp_o[SJF_HARTS_LSB+:NUM_HARTS] = fl_snp_harts_q;
    trk_snp_o[SJF_FWD_HART_LSB+:HART_W] = trk_hart_i;
    trk_snp_o[SJF_FWD_TXN_LSB+:TXN_W] = trk_txn_i;
  end

  // DataPull once the write data is registered, Comp once everything it covers is over
  assign fl_want_pull = fl_need_pull_q && !fl_pull_load_q && fl_exp_array_sent_q;
  assign fl_want_comp = fl_need_comp_q && !fl_comp_load_q && fl_snoop_ok &&
      (!fl_need_drop || fl_drop_sent_q) &&
      (!fl_need_pull_q || (fl_pull_load_q && fl_landed_q)) &&
      (!fl_need_flush_q || fl_flush_done_q);
  assign trk_rspo_req_o = trk_active_i && (fl_want_pull || fl_want_comp);

  always @* begin
    trk_rspo_o = {RSPO_FLIT_W{1'b0}};
    trk_rspo_o[RSPOF_OP_LSB+:RSPO_OP_W] = (trk_active_i && fl_want_pull) ? RSPO_DATA_PULL : RSPO_COMP;
    trk_rspo_o[RSPOF_HART_LSB+:HART_W] = trk_hart_i;
    trk_rspo_o[RSPOF_TXN_LSB+:TXN_W] = trk_txn_i;
    trk_rspo_o[RSPOF_TRK_LSB+:TRK_W] = SELF;
    trk_rspo_o[RSPOF_GRANT_LSB+:GRANT_W] = fl_grant_q;
    trk_rspo_o[RSPOF_ERR_LSB] = fl_err_q;
  end

  // Memory jobs: a cancel of an unused clean entry, the fill read once a dirty victim's
  // read-out is queued, and the flush wait once a clean write is in the buffer. The read goes
  // out alongside its expectation, because the data array holds fill beats that arrive first.
  assign fl_flush_ok = !fl_wb_q || (fl_deposit_q ?
      (fl_snp_done_q && (fl_snp_data_q ? fl_rd_wbb_done_q : fl_cancel_load_q)) : fl_rd_wbb_done_q);
  assign fl_want_cancel = fl_need_cancel_q && !fl_cancel_load_q;
  assign fl_want_read = fl_need_read_q && !fl_read_load_q && (!fl_vic_dirty_q || fl_safe_q);
  assign fl_want_flush = fl_need_flush_q && !fl_flush_load_q && fl_flush_ok;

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
    trk_mjob_o[MJF_WBB_LSB+:WBB_W] = fl_wbb_q;
    case (fl_msel)
      MSEL_CANCEL: trk_mjob_o[MJF_KIND_LSB+:MJK_W] = MJK_CANCEL;
      MSEL_READ: trk_mjob_o[MJF_KIND_LSB+:MJK_W] = MJK_READ;
      default: trk_mjob_o[MJF_KIND_LSB+:MJK_W] = MJK_FLUSH_WAIT;
    endcase
  end


  // Directory update once the outcome is known
  assign fl_want_dirupd = fl_need_dirupd_q && !fl_dirupd_load_q;
  assign trk_dirupd_req_o = trk_active_i && fl_want_dirupd;
  assign trk_way_o = fl_way_q;
  assign trk_dstate_o = fl_nstate_q;
  assign trk_dsharers_o = fl_nsharers_q;

  // Release once every step is over
  assign fl_finished = (!fl_need_exp_array_q || fl_exp_array_sent_q) &&
      (!fl_need_exp_fill_q || fl_fill_done_q) && fl_snoop_ok &&
      (!fl_need_pull_q || fl_landed_q) &&
      (!(fl_deposit_q && fl_snp_done_q && fl_snp_data_q) || fl_landed_q) &&
      (!fl_need_drop || fl_drop_sent_q) &&
      (!fl_need_read_q || fl_read_load_q) && (!fl_need_rd_hart_q || fl_rd_hart_done_q) &&
      (!fl_need_comp_q || fl_comp_load_q) && (!fl_need_rd_wbb_q || fl_rd_wbb_done_q) &&
      (!fl_need_cancel_q || fl_cancel_load_q) && (!fl_need_flush_q || fl_flush_done_q) &&
      (!fl_need_dirupd_q || fl_dirupd_done_q) && (!fl_need_ack_q || fl_ack_done_q || trk_ack_i) &&
      (!fl_need_vic_q || fl_vic_done_q);


  assign trk_finished_o = fl_finished;
  assign trk_updating_o = trk_active_i && fl_dirupd_load_q && !fl_dirupd_done_q;

endmodule
