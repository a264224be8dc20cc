// Steps of an active tracker

module apl_trk_flow #(
    parameter integer ENTRY  = 0,
    parameter integer AMO_EN = 1
) (
    clk,
    rst_n,
    trk_plan_i,
    trk_read_sent_i,
    trk_wfail_i,
    trk_active_i,
    trk_updated_i,
    tp_start_i,
    trk_hart_i,
    trk_txn_i,
    trk_line_i,
    trk_operand_i,
    trk_ack_i,
    trk_sdone_i,
    hm_sdone_i,
    trk_ddone_i,
    dt_ddone_i,
    trk_mdone_i,
    mem_mdone_i,
    trk_ret_i,
    mem_ret_err_i,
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
    trk_ack_last_o,
    trk_ack_wait_o,
    trk_ack_hart_o,
    trk_updating_o,
    trk_mem_wait_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_flow.vh"

  input wire clk;
  input wire rst_n;

  // Start with a plan, and the tracker's own state
  input wire trk_plan_i;
  input wire trk_read_sent_i;
  input wire trk_wfail_i;
  input wire trk_active_i;
  input wire trk_updated_i;
  input wire [START_W-1:0] tp_start_i;
  input wire [HART_W-1:0] trk_hart_i;
  input wire [TXN_W-1:0] trk_txn_i;
  input wire [LINE_W-1:0] trk_line_i;

  // Operand of an atomic, stored in the data array
  input wire trk_operand_i;

  // Completions
  input wire trk_ack_i;
  input wire trk_sdone_i;
  input wire [SDONE_W-1:0] hm_sdone_i;
  input wire trk_ddone_i;
  input wire [DDONE_W-1:0] dt_ddone_i;
  input wire trk_mdone_i;
  input wire [MDONE_W-1:0] mem_mdone_i;
  input wire trk_ret_i;
  input wire mem_ret_err_i;
  input wire trk_edone_i;
  input wire [EDK_W-1:0] trk_edone_kind_i;

  // Requests onto the issue ports
  output wire trk_dirupd_req_o;
  input wire trk_dirupd_load_i;
  output wire [WAY_W-1:0] trk_way_o;
  output wire [HST_W-1:0] trk_dstate_o;
  output wire [NUM_HARTS-1:0] trk_dsharers_o;
  output wire trk_rspo_req_o;
  output wire [RSPO_FLIT_W-1:0] trk_rspo_o;
  input wire trk_rspo_load_i;
  output wire trk_snp_req_o;
  output wire [SJOB_W-1:0] trk_snp_o;
  input wire trk_snp_load_i;
  output wire trk_djob_req_o;
  output wire [DJOB_W-1:0] trk_djob_o;
  input wire trk_djob_load_i;
  input wire trk_djob_sent_i;
  output wire trk_mjob_req_o;
  output wire [MJOB_W-1:0] trk_mjob_o;
  input wire trk_mjob_load_i;

  // Every step over, only the CompAck left, and a directory update outstanding
  output wire trk_finished_o;
  output wire trk_ack_last_o;

  // CompAck still owed, and the hart that owes it
  output wire trk_ack_wait_o;
  output wire [HART_W-1:0] trk_ack_hart_o;
  output wire trk_updating_o;
  output wire trk_mem_wait_o;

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
  reg [HART_W-1:0] fl_target_q;
  wire fl_amo_q;
  wire fl_amo_plan;

  // Memory job held until a write of the line retires
  reg fl_wait_read_q;
  reg fl_wait_flush_q;
  wire fl_mem_wait;
  wire fl_wait_read;
  wire fl_wait_flush;
  wire fl_woken;
  wire [LOAD_W-1:0] fl_load_again;

  // Second directory pass after a read that failed once the first one was taken
  reg fl_redo_q;
  wire fl_redo_go;
  wire [SEEN_W-1:0] fl_seen_again;

  // Steps needed, jobs loaded, and transfers and completions seen
  reg [NEED_W-1:0] fl_need_q;
  reg [LOAD_W-1:0] fl_load_q;
  reg [SEEN_W-1:0] fl_seen_q;
  wire [NEED_W-1:0] fl_need_plan;
  reg [NEED_W-1:0] fl_need_more;
  wire [LOAD_W-1:0] fl_load_jobs;
  wire [LOAD_W-1:0] fl_load_now;
  reg [SEEN_W-1:0] fl_seen_now;

  wire [DJK_W-1:0] fl_ddone_kind;
  wire fl_ddone_err;
  wire fl_fill_err;
  wire fl_amo_done;
  wire fl_amo_wipe;
  wire fl_row_failed;
  wire [HST_W-1:0] fl_row_state;
  wire [NUM_HARTS-1:0] fl_row_sharers;
  wire fl_read_failed;
  wire [NUM_HARTS-1:0] fl_reader;
  reg [HST_W-1:0] fl_fail_state;
  reg [NUM_HARTS-1:0] fl_fail_sharers;
  wire fl_sdone_fwd;
  wire fl_sdone_data;
  wire [NUM_HARTS-1:0] fl_sdone_imask;
  wire fl_snp_event;
  wire fl_snp_answered;
  wire fl_offer_event;
  wire fl_offer_accept;
  wire fl_fwd_snoop;
  wire fl_no_copy;
  reg [HST_W-1:0] fl_out_state;
  reg [NUM_HARTS-1:0] fl_out_sharers;
  wire fl_out_changed;

  wire fl_snoop_ok;
  wire fl_need_drop;
  wire fl_rest_done;
  wire fl_finished;


  // Decode completions
  assign fl_ddone_kind = dt_ddone_i[DDF_KIND_LSB+:DJK_W];
  assign fl_ddone_err = dt_ddone_i[DDF_ERR_LSB];
  assign fl_fill_err = trk_ddone_i && (fl_ddone_kind == DJK_EXP_FILL) && fl_ddone_err;
  assign fl_sdone_fwd = hm_sdone_i[SDF_FWD_LSB];
  assign fl_sdone_data = hm_sdone_i[SDF_DATA_LSB];
  assign fl_sdone_imask = hm_sdone_i[SDF_IMASK_LSB+:NUM_HARTS];
  assign fl_snp_event = trk_sdone_i && (hm_sdone_i[SDF_SRC_LSB+:SJS_W] == SJS_TRK);
  assign fl_snp_answered = fl_snp_event && fl_need_q[NEED_SNP];
  assign fl_offer_event = trk_sdone_i && (hm_sdone_i[XDF_SRC_LSB+:SJS_W] == SJS_STASH) &&
      fl_need_q[NEED_OFFER];
  assign fl_offer_accept = fl_offer_event && hm_sdone_i[XDF_ACCEPT_LSB];


  // A read of the slice copy that found a double-bit error installs nothing, so its requester
  // leaves the row. A job sent with the error flag (a fenced miss, grant none) changes nothing.
  assign fl_read_failed = trk_ddone_i && (fl_ddone_kind == DJK_RD_HART) &&
      fl_load_q[LOAD_RD_HART] && fl_ddone_err && !fl_err_q && (fl_grant_q != GRANT_NONE);
  assign fl_reader = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} <<
      (fl_seen_q[SEEN_ACCEPT] ? fl_target_q : trk_hart_i);

  // Drop the reader from the row. A line granted E equals memory and goes, one granted M stays
  // M{} with the damaged copy, and an O line left without sharers is M{}.
  always @* begin
    fl_fail_state   = fl_nstate_q;
    fl_fail_sharers = fl_nsharers_q & ~fl_reader;
    if (fl_grant_q == GRANT_E) begin
      fl_fail_state   = HST_I;
      fl_fail_sharers = {NUM_HARTS{1'b0}};
    end else if (fl_grant_q == GRANT_M) begin
      fl_fail_state   = HST_M;
      fl_fail_sharers = {NUM_HARTS{1'b0}};
    end else if ((fl_nstate_q == HST_O) && (fl_fail_sharers == {NUM_HARTS{1'b0}})) begin
      fl_fail_state = HST_M;
    end
  end


  // Atomic steps. An atomic that found a double-bit error in its beat wrote nothing, and its row
  // goes invalid when memory still holds the line. Its job went without the error flag, which
  // stays clear in an atomic flow once the fill is in.
  generate
    if (AMO_EN != 0) begin : g_atomic
      reg fl_atomic_q;
      reg fl_amo_clean_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fl_atomic_q <= 1'b0;
          fl_amo_clean_q <= 1'b0;
        end else if (trk_plan_i) begin
          fl_atomic_q <= fl_amo_plan;
          // Only an I or S copy is known clean, because the row does not record whether an E
          // owner got M
          fl_amo_clean_q <= !tp_start_i[STF_HIT_LSB] ||
              (tp_start_i[STF_OSTATE_LSB+:HST_W] == HST_S);
        end
      end

      assign fl_amo_plan = (tp_start_i[STF_RESP_LSB+:RK_W] == RK_ATOMIC);
      assign fl_amo_q = fl_atomic_q;
      assign fl_amo_done = trk_ddone_i && (fl_ddone_kind == DJK_AMO) && fl_load_q[LOAD_AMO];
      assign fl_amo_wipe = fl_amo_done && fl_ddone_err && !fl_err_q && fl_amo_clean_q;
      assign fl_row_state = fl_amo_wipe ? HST_I : fl_fail_state;
      assign fl_row_sharers = fl_amo_wipe ? {NUM_HARTS{1'b0}} : fl_fail_sharers;
    end else begin : g_no_atomic
      assign fl_amo_plan = 1'b0;
      assign fl_amo_q = 1'b0;
      assign fl_amo_done = 1'b0;
      assign fl_amo_wipe = 1'b0;
      assign fl_row_state = fl_fail_state;
      assign fl_row_sharers = fl_fail_sharers;
    end
  endgenerate

  assign fl_row_failed = fl_read_failed || fl_amo_wipe;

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


  // Hold a memory job that must wait for a write of the line, and send it again after the next
  // retirement of the line. The job stays marked as loaded while it waits.
  // The wait flag is live from the cycle after the memory port's answer, which announces every
  // retirement that its lookup left out from that cycle on.
  assign fl_mem_wait = trk_mdone_i && mem_mdone_i[MDF_WAIT_LSB];
  assign fl_wait_read = fl_mem_wait && (mem_mdone_i[MDF_KIND_LSB+:MJK_W] == MJK_READ);
  assign fl_wait_flush = fl_mem_wait && (mem_mdone_i[MDF_KIND_LSB+:MJK_W] == MJK_FLUSH_WAIT);
  assign fl_woken = trk_ret_i && (fl_wait_read_q || fl_wait_flush_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_wait_read_q  <= 1'b0;
      fl_wait_flush_q <= 1'b0;
    end else if (trk_plan_i) begin
      fl_wait_read_q  <= 1'b0;
      fl_wait_flush_q <= 1'b0;
    end else if (trk_active_i) begin
      fl_wait_read_q  <= (fl_wait_read_q && !trk_ret_i) || fl_wait_read;
      fl_wait_flush_q <= (fl_wait_flush_q && !trk_ret_i) || fl_wait_flush;
    end
  end

  assign fl_load_again = ({{(LOAD_W - 1) {1'b0}}, fl_woken && fl_wait_read_q} << LOAD_READ) |
      ({{(LOAD_W - 1) {1'b0}}, fl_woken && fl_wait_flush_q} << LOAD_FLUSH) |
      ({{(LOAD_W - 1) {1'b0}}, fl_redo_go} << LOAD_DIRUPD);
  assign fl_seen_again = {{(SEEN_W - 1) {1'b0}}, fl_redo_go} << SEEN_DIRUPD;

  // Take the directory pass again when the read of the slice copy fails after the pass took
  // the row. The update does not wait for the read, because most reads that need one (a
  // forward that found no copy) would otherwise hold their tracker for a pipeline pass longer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_redo_q <= 1'b0;
    end else if (trk_plan_i) begin
      fl_redo_q <= 1'b0;
    end else if (trk_active_i) begin
      if (fl_read_failed && (fl_load_q[LOAD_DIRUPD] || trk_dirupd_load_i)) begin
        fl_redo_q <= 1'b1;
      end else if (fl_redo_go) begin
        fl_redo_q <= 1'b0;
      end
    end
  end

  assign fl_redo_go = fl_redo_q && fl_seen_q[SEEN_DIRUPD];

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
      fl_target_q <= {HART_W{1'b0}};
    end else if (trk_plan_i) begin
      fl_way_q <= tp_start_i[STF_WAY_LSB+:WAY_W];
      fl_nstate_q <= tp_start_i[STF_NSTATE_LSB+:HST_W];
      fl_nsharers_q <= tp_start_i[STF_NSHARERS_LSB+:NUM_HARTS];
      fl_snp_op_q <= tp_start_i[STF_SNP_OP_LSB+:SNP_OP_W];
      fl_snp_harts_q <= tp_start_i[STF_SNP_HARTS_LSB+:NUM_HARTS];
      fl_grant_q <= tp_start_i[STF_GRANT_LSB+:GRANT_W];
      fl_err_q <= tp_start_i[STF_ERR_LSB] || trk_wfail_i;
      fl_wbb_q <= tp_start_i[STF_WBB_LSB+:WBB_W];
      fl_deposit_q <= tp_start_i[STF_DEPOSIT_LSB];
      fl_wb_q <= tp_start_i[STF_WB_LSB] && tp_start_i[STF_WBB_VALID_LSB];
      fl_vic_dirty_q <= tp_start_i[STF_VIC_VALID_LSB] &&
          ((tp_start_i[STF_VIC_STATE_LSB+:HST_W] == HST_M) ||
           (tp_start_i[STF_VIC_STATE_LSB+:HST_W] == HST_O));
      fl_target_q <= tp_start_i[STF_TARGET_LSB+:HART_W];
    end else if (trk_active_i) begin
      if (fl_snp_answered) begin
        fl_nstate_q   <= fl_out_state;
        fl_nsharers_q <= fl_out_sharers;
        if (fl_no_copy) begin
          fl_grant_q <= GRANT_E;
        end
      end else if (fl_fill_err) begin
        fl_nstate_q   <= HST_I;
        fl_nsharers_q <= {NUM_HARTS{1'b0}};
      end else if (fl_row_failed) begin
        fl_nstate_q   <= fl_row_state;
        fl_nsharers_q <= fl_row_sharers;
      end
      if ((trk_mdone_i && fl_load_q[LOAD_FLUSH] && mem_mdone_i[MDF_ERR_LSB]) ||
          (fl_woken && fl_wait_flush_q && mem_ret_err_i) ||
          (trk_wfail_i && !fl_load_q[LOAD_COMP]) || (fl_fill_err && fl_amo_q)) begin
        fl_err_q <= 1'b1;
      end
      // An accepted offer sends the line to the target in S and leaves it O{T}
      if (fl_offer_accept) begin
        fl_nstate_q <= HST_O;
        fl_nsharers_q <= {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << fl_target_q;
        fl_grant_q <= GRANT_S;
      end
    end
  end


  // Steps the plan needs
  assign fl_need_plan[NEED_EXP_ARRAY] = tp_start_i[STF_DEPOSIT_LSB] || tp_start_i[STF_PULL_LSB];
  assign fl_need_plan[NEED_EXP_FILL] = (tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_MEM);
  assign fl_need_plan[NEED_SNP] = tp_start_i[STF_SNP_VALID_LSB];
  assign fl_need_plan[NEED_PULL] = tp_start_i[STF_PULL_LSB];
  assign fl_need_plan[NEED_READ] = (tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_MEM);
  assign fl_need_plan[NEED_RD_HART] = (tp_start_i[STF_RESP_LSB+:RK_W] == RK_COMP_DATA) &&
      ((tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_ARRAY) ||
       (tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_NONE));
  assign fl_need_plan[NEED_COMP] = (tp_start_i[STF_RESP_LSB+:RK_W] == RK_COMP);
  assign fl_need_plan[NEED_RD_WBB] = tp_start_i[STF_WB_LSB] && tp_start_i[STF_WBB_VALID_LSB] &&
      !tp_start_i[STF_DEPOSIT_LSB];
  assign fl_need_plan[NEED_CANCEL] = 1'b0;
  assign fl_need_plan[NEED_FLUSH] = tp_start_i[STF_WB_LSB] || tp_start_i[STF_FLUSH_WAIT_LSB];
  assign fl_need_plan[NEED_DIRUPD] = 1'b0;
  assign fl_need_plan[NEED_ACK] = tp_start_i[STF_ACK_LSB];
  assign fl_need_plan[NEED_VIC] = tp_start_i[STF_VIC_VALID_LSB];
  assign fl_need_plan[NEED_OFFER] = (tp_start_i[STF_OP_LSB+:REQ_OP_W] == REQ_STASH) &&
      !tp_start_i[STF_ERR_LSB];
  assign fl_need_plan[NEED_AMO] = fl_amo_plan;

  // Steps that outcomes add. A deposit decides between reading the entry out and cancelling
  // it, and an accepted offer sends data, waits for its CompAck and updates the row.
  always @* begin
    fl_need_more = {NEED_W{1'b0}};
    if (fl_snp_answered) begin
      fl_need_more[NEED_RD_HART] = fl_no_copy;
      fl_need_more[NEED_RD_WBB]  = fl_wb_q && fl_deposit_q && fl_sdone_data;
      fl_need_more[NEED_CANCEL]  = fl_wb_q && fl_deposit_q && !fl_sdone_data;
      fl_need_more[NEED_DIRUPD]  = fl_out_changed;
    end
    if (fl_fill_err && (fl_nstate_q != HST_I)) begin
      fl_need_more[NEED_DIRUPD] = 1'b1;
    end
    if (fl_offer_accept) begin
      fl_need_more[NEED_RD_HART] = 1'b1;
      fl_need_more[NEED_ACK] = 1'b1;
      fl_need_more[NEED_DIRUPD] = 1'b1;
    end
    if (fl_row_failed) begin
      fl_need_more[NEED_DIRUPD] = 1'b1;
    end
  end

  // Transfers and completions, taken by their kind and only for a step this tracker took. An
  // expectation is the first data job of a flow, so the first transfer after it is its own, and
  // a drop waits for the expectations while reads wait for it.
  always @* begin
    fl_seen_now = {SEEN_W{1'b0}};
    fl_seen_now[SEEN_EXP_ARRAY] = trk_djob_sent_i && fl_load_q[LOAD_EXP_ARRAY];
    fl_seen_now[SEEN_EXP_FILL] = trk_djob_sent_i && fl_load_q[LOAD_EXP_FILL];
    fl_seen_now[SEEN_DROP] = trk_djob_sent_i && fl_load_q[LOAD_DROP];
    fl_seen_now[SEEN_SNP] = fl_snp_answered;
    fl_seen_now[SEEN_SNP_DATA] = fl_snp_answered && fl_sdone_data;
    fl_seen_now[SEEN_LANDED] = trk_ddone_i && (fl_ddone_kind == DJK_EXP_ARRAY) &&
        fl_need_q[NEED_EXP_ARRAY];
    fl_seen_now[SEEN_FILL] = trk_ddone_i && (fl_ddone_kind == DJK_EXP_FILL) &&
        fl_need_q[NEED_EXP_FILL];
    fl_seen_now[SEEN_RD_HART] = trk_ddone_i && (fl_ddone_kind == DJK_RD_HART) &&
        fl_load_q[LOAD_RD_HART];
    fl_seen_now[SEEN_RD_WBB] = trk_ddone_i && (fl_ddone_kind == DJK_RD_WBB) &&
        fl_load_q[LOAD_RD_WBB];
    fl_seen_now[SEEN_FLUSH] = trk_mdone_i && fl_load_q[LOAD_FLUSH] && !mem_mdone_i[MDF_WAIT_LSB];
    fl_seen_now[SEEN_DIRUPD] = trk_updated_i;
    fl_seen_now[SEEN_ACK] = trk_ack_i;
    fl_seen_now[SEEN_SAFE] = trk_edone_i && (trk_edone_kind_i == EDK_SAFE);
    fl_seen_now[SEEN_VIC] = trk_edone_i && (trk_edone_kind_i == EDK_DONE);
    fl_seen_now[SEEN_OFFER] = fl_offer_event;
    fl_seen_now[SEEN_ACCEPT] = fl_offer_accept;
    fl_seen_now[SEEN_AMO] = fl_amo_done;
  end

  assign fl_load_now = fl_load_jobs | ({{(LOAD_W - 1) {1'b0}}, trk_dirupd_load_i} << LOAD_DIRUPD);

  // Clear the step vectors at a start, and collect steps as the flow goes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_need_q <= {NEED_W{1'b0}};
      fl_load_q <= {LOAD_W{1'b0}};
      fl_seen_q <= {SEEN_W{1'b0}};
    end else if (trk_plan_i) begin
      fl_need_q <= fl_need_plan;
      fl_load_q <= {{(LOAD_W - 1) {1'b0}}, trk_read_sent_i} << LOAD_READ;
      fl_seen_q <= {SEEN_W{1'b0}};
    end else if (trk_active_i) begin
      fl_need_q <= fl_need_q | fl_need_more;
      fl_load_q <= (fl_load_q | fl_load_now) & ~fl_load_again;
      fl_seen_q <= (fl_seen_q | fl_seen_now) & ~fl_seen_again;
    end
  end


  // Clear the deposit destination when the snoop brought no data, so no stale entry outlives
  // the flow. The tracker's next expectation would otherwise find it still registered.
  assign fl_need_drop = fl_deposit_q && !fl_need_q[NEED_PULL] && fl_seen_q[SEEN_SNP] &&
      !fl_seen_q[SEEN_SNP_DATA];

  // Jobs onto the issue ports
  apl_trk_flow_jobs #(
      .ENTRY (ENTRY),
      .AMO_EN(AMO_EN)
  ) u_jobs (
      .trk_active_i   (trk_active_i),
      .fl_need_i      (fl_need_q),
      .fl_load_i      (fl_load_q),
      .fl_seen_i      (fl_seen_q),
      .fl_need_drop_i (fl_need_drop),
      .fl_way_i       (fl_way_q),
      .fl_grant_i     (fl_grant_q),
      .fl_err_i       (fl_err_q),
      .fl_wbb_i       (fl_wbb_q),
      .fl_deposit_i   (fl_deposit_q),
      .fl_wb_i        (fl_wb_q),
      .fl_vic_dirty_i (fl_vic_dirty_q),
      .fl_snp_op_i    (fl_snp_op_q),
      .fl_snp_harts_i (fl_snp_harts_q),
      .fl_target_i    (fl_target_q),
      .fl_amo_i       (fl_amo_q),
      .trk_operand_i  (trk_operand_i),
      .trk_hart_i     (trk_hart_i),
      .trk_txn_i      (trk_txn_i),
      .trk_line_i     (trk_line_i),
      .trk_rspo_req_o (trk_rspo_req_o),
      .trk_rspo_o     (trk_rspo_o),
      .trk_rspo_load_i(trk_rspo_load_i),
      .trk_snp_req_o  (trk_snp_req_o),
      .trk_snp_o      (trk_snp_o),
      .trk_snp_load_i (trk_snp_load_i),
      .trk_djob_req_o (trk_djob_req_o),
      .trk_djob_o     (trk_djob_o),
      .trk_djob_load_i(trk_djob_load_i),
      .trk_mjob_req_o (trk_mjob_req_o),
      .trk_mjob_o     (trk_mjob_o),
      .trk_mjob_load_i(trk_mjob_load_i),
      .fl_load_o      (fl_load_jobs)
  );


  // Directory update once the outcome is known
  assign trk_dirupd_req_o = trk_active_i && fl_need_q[NEED_DIRUPD] && !fl_load_q[LOAD_DIRUPD];
  assign trk_way_o = fl_way_q;
  assign trk_dstate_o = fl_nstate_q;
  assign trk_dsharers_o = fl_nsharers_q;

  // Release once every step is over
  assign fl_snoop_ok = !fl_need_q[NEED_SNP] || fl_seen_q[SEEN_SNP];
  assign fl_rest_done = (!fl_need_q[NEED_EXP_ARRAY] || fl_seen_q[SEEN_EXP_ARRAY]) &&
      (!fl_need_q[NEED_EXP_FILL] || fl_seen_q[SEEN_FILL]) && fl_snoop_ok &&
      (!fl_need_q[NEED_PULL] || fl_seen_q[SEEN_LANDED]) &&
      (!(fl_deposit_q && fl_seen_q[SEEN_SNP] && fl_seen_q[SEEN_SNP_DATA]) ||
       fl_seen_q[SEEN_LANDED]) &&
      (!fl_need_drop || fl_seen_q[SEEN_DROP]) &&
      (!fl_need_q[NEED_READ] || fl_load_q[LOAD_READ]) &&
      (!fl_need_q[NEED_RD_HART] || fl_seen_q[SEEN_RD_HART]) &&
      (!fl_need_q[NEED_COMP] || fl_load_q[LOAD_COMP]) &&
      (!fl_need_q[NEED_RD_WBB] || fl_seen_q[SEEN_RD_WBB]) &&
      (!fl_need_q[NEED_CANCEL] || fl_load_q[LOAD_CANCEL]) &&
      (!fl_need_q[NEED_FLUSH] || fl_seen_q[SEEN_FLUSH]) &&
      (!fl_need_q[NEED_DIRUPD] || fl_seen_q[SEEN_DIRUPD]) &&
      (!fl_need_q[NEED_VIC] || fl_seen_q[SEEN_VIC]) &&
      (!fl_need_q[NEED_OFFER] || fl_seen_q[SEEN_OFFER]) &&
      (!fl_need_q[NEED_AMO] || fl_seen_q[SEEN_AMO]) && !fl_redo_q;
  assign fl_finished = fl_rest_done && (!fl_need_q[NEED_ACK] || fl_seen_q[SEEN_ACK] || trk_ack_i);

  assign trk_finished_o = fl_finished;
  assign trk_ack_last_o = trk_active_i && fl_rest_done && fl_need_q[NEED_ACK] && !fl_seen_q[SEEN_ACK];

  // Expect the CompAck from the requester, or from the target once an offer is accepted
  assign trk_ack_wait_o = trk_active_i && fl_need_q[NEED_ACK] && !fl_seen_q[SEEN_ACK];
  assign trk_ack_hart_o = fl_seen_q[SEEN_ACCEPT] ? fl_target_q : trk_hart_i;
  assign trk_updating_o = trk_active_i && fl_load_q[LOAD_DIRUPD] && !fl_seen_q[SEEN_DIRUPD];
  assign trk_mem_wait_o = fl_wait_read_q || fl_wait_flush_q;

endmodule
