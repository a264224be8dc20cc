// Victim eviction

module apl_evict (
    clk,
    rst_n,
    tp_start_valid_i,
    tp_start_i,
    ev_snp_valid_o,
    hm_ev_snp_ready_i,
    ev_snp_o,
    hm_sdone_valid_i,
    hm_sdone_i,
    ev_djob_valid_o,
    dt_ev_djob_ready_i,
    ev_djob_o,
    dt_ddone_valid_i,
    dt_ddone_i,
    ev_mjob_valid_o,
    mem_ev_mjob_ready_i,
    ev_mjob_o,
    ev_edone_valid_o,
    ev_edone_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  // Data track of a victim
  localparam integer DST_W = 4;
  localparam [DST_W-1:0] DST_IDLE = 4'd0;
  localparam [DST_W-1:0] DST_RD_REQ = 4'd1;
  localparam [DST_W-1:0] DST_RD_WAIT = 4'd2;
  localparam [DST_W-1:0] DST_EXP_REQ = 4'd3;
  localparam [DST_W-1:0] DST_EXP_WAIT = 4'd4;
  localparam [DST_W-1:0] DST_DROP_REQ = 4'd5;
  localparam [DST_W-1:0] DST_DROP_OUT = 4'd6;
  localparam [DST_W-1:0] DST_CANCEL_REQ = 4'd7;
  localparam [DST_W-1:0] DST_CANCEL_OUT = 4'd8;

  // Snoop track of a victim
  localparam integer SST_W = 2;
  localparam [SST_W-1:0] SST_IDLE = 2'd0;
  localparam [SST_W-1:0] SST_HOLD = 2'd1;
  localparam [SST_W-1:0] SST_REQ = 2'd2;
  localparam [SST_W-1:0] SST_WAIT = 2'd3;

  input wire clk;
  input wire rst_n;

  // Tracker starts, of which only the victim fields are used
  input wire tp_start_valid_i;
  input wire [START_W-1:0] tp_start_i;

  // Back-invalidation
  output wire ev_snp_valid_o;
  input wire hm_ev_snp_ready_i;
  output wire [SJOB_W-1:0] ev_snp_o;
  input wire hm_sdone_valid_i;
  input wire [SDONE_W-1:0] hm_sdone_i;

  // Data array jobs and their completions
  output wire ev_djob_valid_o;
  input wire dt_ev_djob_ready_i;
  output wire [DJOB_W-1:0] ev_djob_o;
  input wire dt_ddone_valid_i;
  // A read-out error poisons the entry in the memory port, which sees it on the buffer write
  input wire [DDONE_W-1:0] dt_ddone_i;

  // Writeback buffer cancel
  output wire ev_mjob_valid_o;
  input wire mem_ev_mjob_ready_i;
  output wire [MJOB_W-1:0] ev_mjob_o;

  // Progress to the trackers
  output wire ev_edone_valid_o;
  output wire [EDONE_W-1:0] ev_edone_o;

  // Victim records
  reg [NUM_TRK-1:0] ev_busy_q;
  reg [NUM_TRK*DST_W-1:0] ev_dstate_q;
  reg [NUM_TRK*SST_W-1:0] ev_sstate_q;
  reg [NUM_TRK-1:0] ev_safe_req_q;
  reg [NUM_TRK-1:0] ev_safe_sent_q;
  reg [NUM_TRK*LINE_W-1:0] ev_line_q;
  reg [NUM_TRK*NUM_HARTS-1:0] ev_sharers_q;
  reg [NUM_TRK*WAY_W-1:0] ev_way_q;
  reg [NUM_TRK*WBB_W-1:0] ev_wbb_q;

  // Start decode
  wire [TRK_W-1:0] ev_start_trk;
  wire [HST_W-1:0] ev_start_state;
  wire [NUM_HARTS-1:0] ev_start_sharers;
  wire ev_start_take;
  wire ev_start_dirty;
  wire ev_start_owner;
  wire ev_start_snoop;
  reg [DST_W-1:0] ev_start_dstate;
  reg [SST_W-1:0] ev_start_sstate;
  wire [NUM_TRK-1:0] ev_start_oh;
  wire [NUM_TRK-1:0] ev_start_any_oh;

  // Completion decode
  wire [DJK_W-1:0] ev_ddone_kind;
  wire [NUM_TRK-1:0] ev_ddone_oh;
  wire [NUM_TRK-1:0] ev_rd_done;
  wire [NUM_TRK-1:0] ev_exp_done;
  wire ev_sdone_take;
  wire ev_sdone_data;
  wire [NUM_TRK-1:0] ev_sdone_oh;

  // Data job port
  wire [NUM_TRK-1:0] ev_dj_req;
  wire [NUM_TRK-1:0] ev_dj_is_exp;
  wire [NUM_TRK-1:0] ev_dj_is_drop;
  wire [NUM_TRK-1:0] ev_dj_grant;
  wire [TRK_W-1:0] ev_dj_index;
  wire ev_dj_any;
  wire ev_dj_load;
  wire ev_dj_xfer;
  wire [NUM_TRK-1:0] ev_dj_exp_sent;
  wire [NUM_TRK-1:0] ev_dj_rd_sent;
  wire [NUM_TRK-1:0] ev_dj_drop_sent;
  reg [DJOB_W-1:0] ev_dj_next;
  reg ev_dj_valid_q;
  reg [DJOB_W-1:0] ev_dj_q;

  // Snoop job port
  wire [NUM_TRK-1:0] ev_sn_req;
  wire [NUM_TRK-1:0] ev_sn_grant;
  wire [TRK_W-1:0] ev_sn_index;
  wire ev_sn_any;
  wire ev_sn_load;
  reg [SJOB_W-1:0] ev_sn_next;
  reg ev_sn_valid_q;
  reg [SJOB_W-1:0] ev_sn_q;

  // Memory job port
  wire [NUM_TRK-1:0] ev_mj_req;
  wire [NUM_TRK-1:0] ev_mj_grant;
  wire [TRK_W-1:0] ev_mj_index;
  wire ev_mj_any;
  wire ev_mj_load;
  wire ev_mj_xfer;
  wire [NUM_TRK-1:0] ev_mj_sent;
  reg ev_mj_valid_q;
  reg [MJOB_W-1:0] ev_mj_q;

  // Progress events
  wire [NUM_TRK-1:0] ev_done_ready;
  wire [NUM_TRK-1:0] ev_ed_req;
  wire [NUM_TRK-1:0] ev_ed_grant;
  wire [TRK_W-1:0] ev_ed_index;
  wire ev_ed_any;
  reg ev_ed_valid_q;
  reg [EDONE_W-1:0] ev_ed_q;

  // Fields of the granted victim on each port
  reg ev_dj_sel_exp;
  reg ev_dj_sel_drop;
  reg [LINE_W-1:0] ev_dj_sel_line;
  reg [WAY_W-1:0] ev_dj_sel_way;
  reg [WBB_W-1:0] ev_dj_sel_wbb;
  reg [LINE_W-1:0] ev_sn_sel_line;
  reg [NUM_HARTS-1:0] ev_sn_sel_harts;
  reg [LINE_W-1:0] ev_mj_sel_line;
  reg [WBB_W-1:0] ev_mj_sel_wbb;
  reg ev_ed_sel_safe;

  genvar entry;
  integer slot;

  // Take active starts that evict a line
  assign ev_start_trk = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign ev_start_state = tp_start_i[STF_VIC_STATE_LSB+:HST_W];
  assign ev_start_sharers = tp_start_i[STF_VIC_SHARERS_LSB+:NUM_HARTS];
  assign ev_start_take = tp_start_valid_i && (tp_start_i[STF_MODE_LSB+:STM_W] == STM_ACTIVE) &&
      tp_start_i[STF_VIC_VALID_LSB];
  assign ev_start_oh = trk_one_hot(ev_start_take, ev_start_trk);
  assign ev_start_any_oh = trk_one_hot(tp_start_valid_i, ev_start_trk);

  // Plan the read-out, the owner data and the back-invalidation
  assign ev_start_dirty = (ev_start_state == HST_M) || (ev_start_state == HST_O);
  assign ev_start_owner = (ev_start_state == HST_E) && tp_start_i[STF_WBB_VALID_LSB];
  assign ev_start_snoop = |ev_start_sharers;

  always @* begin
    if (ev_start_dirty) begin
      ev_start_dstate = DST_RD_REQ;
    end else if (ev_start_owner && ev_start_snoop) begin
      ev_start_dstate = DST_EXP_REQ;
    end else if (ev_start_owner) begin
      ev_start_dstate = DST_CANCEL_REQ;
    end else begin
      ev_start_dstate = DST_IDLE;
    end

    if (!ev_start_snoop) begin
      ev_start_sstate = SST_IDLE;
    end else if (ev_start_owner) begin
      ev_start_sstate = SST_HOLD;
    end else begin
      ev_start_sstate = SST_REQ;
    end
  end

  // Decode completions
  assign ev_ddone_kind = dt_ddone_i[DDF_KIND_LSB+:DJK_W];
  assign ev_ddone_oh = trk_one_hot(dt_ddone_valid_i, dt_ddone_i[DDF_TRK_LSB+:TRK_W]);
  assign ev_rd_done = (ev_ddone_kind == DJK_RD_WBB) ? ev_ddone_oh : {NUM_TRK{1'b0}};
  assign ev_exp_done = (ev_ddone_kind == DJK_EXP_WBB) ? ev_ddone_oh : {NUM_TRK{1'b0}};

  assign ev_sdone_take = hm_sdone_valid_i && (hm_sdone_i[SDF_SRC_LSB+:SJS_W] == SJS_EVICT);
  assign ev_sdone_data = hm_sdone_i[SDF_DATA_LSB];
  assign ev_sdone_oh = trk_one_hot(ev_sdone_take, hm_sdone_i[SDF_TRK_LSB+:TRK_W]);

  // Port transfers that move a victim on
  assign ev_dj_xfer = ev_dj_valid_q && dt_ev_djob_ready_i;
  assign ev_dj_exp_sent = trk_one_hot(
      ev_dj_xfer && (ev_dj_q[DJF_KIND_LSB+:DJK_W] == DJK_EXP_WBB), ev_dj_q[DJF_TRK_LSB+:TRK_W]
  );
  assign ev_dj_rd_sent = trk_one_hot(
      ev_dj_xfer && (ev_dj_q[DJF_KIND_LSB+:DJK_W] == DJK_RD_WBB), ev_dj_q[DJF_TRK_LSB+:TRK_W]
  );
  assign ev_dj_drop_sent = trk_one_hot(
      ev_dj_xfer && (ev_dj_q[DJF_KIND_LSB+:DJK_W] == DJK_DROP_WBB), ev_dj_q[DJF_TRK_LSB+:TRK_W]
  );
  assign ev_mj_xfer = ev_mj_valid_q && mem_ev_mjob_ready_i;
  assign ev_mj_sent = trk_one_hot(ev_mj_xfer, ev_mj_q[MJF_TRK_LSB+:TRK_W]);

  // Per-victim state
  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_entry
      wire [DST_W-1:0] entry_dstate;
      wire [SST_W-1:0] entry_sstate;
      reg [DST_W-1:0] entry_dstate_d;
      reg [SST_W-1:0] entry_sstate_d;
      wire entry_dj_take;
      wire entry_sn_take;
      wire entry_mj_take;
      wire entry_ed_take;

      assign entry_dstate = ev_dstate_q[entry*DST_W+:DST_W];
      assign entry_sstate = ev_sstate_q[entry*SST_W+:SST_W];
      assign entry_dj_take = ev_dj_load && ev_dj_grant[entry];
      assign entry_sn_take = ev_sn_load && ev_sn_grant[entry];
      assign entry_mj_take = ev_mj_load && ev_mj_grant[entry];
      assign entry_ed_take = ev_ed_any && ev_ed_grant[entry];

      // Requests onto the ports
      assign ev_dj_req[entry] = (entry_dstate == DST_RD_REQ) || (entry_dstate == DST_EXP_REQ) ||
          (entry_dstate == DST_DROP_REQ);
      assign ev_dj_is_exp[entry] = (entry_dstate == DST_EXP_REQ);
      assign ev_dj_is_drop[entry] = (entry_dstate == DST_DROP_REQ);
      assign ev_sn_req[entry] = (entry_sstate == SST_REQ);
      assign ev_mj_req[entry] = (entry_dstate == DST_CANCEL_REQ);
      assign ev_done_ready[entry] = ev_busy_q[entry] && ev_safe_sent_q[entry] &&
          (entry_dstate == DST_IDLE) && (entry_sstate == SST_IDLE);
      assign ev_ed_req[entry] = ev_safe_req_q[entry] || ev_done_ready[entry];

      // Step the data track
      always @* begin
        entry_dstate_d = entry_dstate;
        case (entry_dstate)
          DST_RD_REQ: begin
            if (entry_dj_take) begin
              entry_dstate_d = DST_RD_WAIT;
            end
          end
          DST_RD_WAIT: begin
            if (ev_rd_done[entry]) begin
              entry_dstate_d = DST_IDLE;
            end
          end
          DST_EXP_REQ: begin
            if (entry_dj_take) begin
              entry_dstate_d = DST_EXP_WAIT;
            end
          end
          // An owner that answers without data leaves its entry empty, so it is cancelled
          DST_EXP_WAIT: begin
            if (ev_exp_done[entry]) begin
              entry_dstate_d = DST_IDLE;
            end else if (ev_sdone_oh[entry] && !ev_sdone_data) begin
              entry_dstate_d = DST_DROP_REQ;
            end
          end
          // Retire the data array's expectation before the entry is freed, or a later
          // snoop data line of this tracker would still be steered into that entry
          DST_DROP_REQ: begin
            if (entry_dj_take) begin
              entry_dstate_d = DST_DROP_OUT;
            end
          end
          DST_DROP_OUT: begin
            if (ev_dj_drop_sent[entry]) begin
              entry_dstate_d = DST_CANCEL_REQ;
            end
          end
          DST_CANCEL_REQ: begin
            if (entry_mj_take) begin
              entry_dstate_d = DST_CANCEL_OUT;
            end
          end
          DST_CANCEL_OUT: begin
            if (ev_mj_sent[entry]) begin
              entry_dstate_d = DST_IDLE;
            end
          end
          default: begin
            entry_dstate_d = DST_IDLE;
          end
        endcase
        if (ev_start_oh[entry]) begin
          entry_dstate_d = ev_start_dstate;
        end
      end

      // Step the snoop track. The owner is snooped only once the array knows where its data goes.
      always @* begin
        entry_sstate_d = entry_sstate;
        case (entry_sstate)
          SST_HOLD: begin
            if (ev_dj_exp_sent[entry]) begin
              entry_sstate_d = SST_REQ;
            end
          end
          SST_REQ: begin
            if (entry_sn_take) begin
              entry_sstate_d = SST_WAIT;
            end
          end
          SST_WAIT: begin
            if (ev_sdone_oh[entry]) begin
              entry_sstate_d = SST_IDLE;
            end
          end
          default: begin
            entry_sstate_d = SST_IDLE;
          end
        endcase
        if (ev_start_oh[entry]) begin
          entry_sstate_d = ev_start_sstate;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ev_dstate_q[entry*DST_W+:DST_W] <= DST_IDLE;
          ev_sstate_q[entry*SST_W+:SST_W] <= SST_IDLE;
          ev_busy_q[entry] <= 1'b0;
          ev_safe_req_q[entry] <= 1'b0;
          ev_safe_sent_q[entry] <= 1'b0;
        end else begin
          ev_dstate_q[entry*DST_W+:DST_W] <= entry_dstate_d;
          ev_sstate_q[entry*SST_W+:SST_W] <= entry_sstate_d;

          // Busy from the start to the done event
          if (ev_start_oh[entry]) begin
            ev_busy_q[entry] <= 1'b1;
          end else if (entry_ed_take && !ev_safe_req_q[entry]) begin
            ev_busy_q[entry] <= 1'b0;
          end

          // Safe at once without a dirty copy, else once the data array holds the read-out job,
          // because the array then keeps the fill out of the way until the victim is read
          if (ev_start_oh[entry]) begin
            ev_safe_req_q[entry] <= !ev_start_dirty;
          end else if ((entry_dstate == DST_RD_WAIT) && ev_dj_rd_sent[entry]) begin
            ev_safe_req_q[entry] <= 1'b1;
          end else if (entry_ed_take) begin
            ev_safe_req_q[entry] <= 1'b0;
          end

          if (ev_start_oh[entry]) begin
            ev_safe_sent_q[entry] <= 1'b0;
          end else if (entry_ed_take && ev_safe_req_q[entry]) begin
            ev_safe_sent_q[entry] <= 1'b1;
          end
        end
      end

      // Record the victim at every start of an idle entry. The record is read only through
      // the grants of a busy entry, and the take depends on the start mode, so it is left to
      // the state registers.
      always @(posedge clk) begin
        if (ev_start_any_oh[entry] && !ev_busy_q[entry]) begin
          ev_line_q[entry*LINE_W+:LINE_W] <= tp_start_i[STF_VIC_LINE_LSB+:LINE_W];
          ev_sharers_q[entry*NUM_HARTS+:NUM_HARTS] <= ev_start_sharers;
          ev_way_q[entry*WAY_W+:WAY_W] <= tp_start_i[STF_WAY_LSB+:WAY_W];
          ev_wbb_q[entry*WBB_W+:WBB_W] <= tp_start_i[STF_WBB_LSB+:WBB_W];
        end
      end
    end
  endgenerate

  // Select the granted victim's fields with one-hot grants
  always @* begin
    ev_dj_sel_exp   = 1'b0;
    ev_dj_sel_drop  = 1'b0;
    ev_dj_sel_line  = {LINE_W{1'b0}};
    ev_dj_sel_way   = {WAY_W{1'b0}};
    ev_dj_sel_wbb   = {WBB_W{1'b0}};
    ev_sn_sel_line  = {LINE_W{1'b0}};
    ev_sn_sel_harts = {NUM_HARTS{1'b0}};
    ev_mj_sel_line  = {LINE_W{1'b0}};
    ev_mj_sel_wbb   = {WBB_W{1'b0}};
    ev_ed_sel_safe  = 1'b0;
    for (slot = 0; slot < NUM_TRK; slot = slot + 1) begin
      ev_dj_sel_exp = ev_dj_sel_exp | (ev_dj_grant[slot] & ev_dj_is_exp[slot]);
      ev_dj_sel_drop = ev_dj_sel_drop | (ev_dj_grant[slot] & ev_dj_is_drop[slot]);
      ev_dj_sel_line = ev_dj_sel_line |
          (ev_line_q[slot*LINE_W+:LINE_W] & {LINE_W{ev_dj_grant[slot]}});
      ev_dj_sel_way = ev_dj_sel_way | (ev_way_q[slot*WAY_W+:WAY_W] & {WAY_W{ev_dj_grant[slot]}});
      ev_dj_sel_wbb = ev_dj_sel_wbb | (ev_wbb_q[slot*WBB_W+:WBB_W] & {WBB_W{ev_dj_grant[slot]}});
      ev_sn_sel_line = ev_sn_sel_line |
          (ev_line_q[slot*LINE_W+:LINE_W] & {LINE_W{ev_sn_grant[slot]}});
      ev_sn_sel_harts = ev_sn_sel_harts |
          (ev_sharers_q[slot*NUM_HARTS+:NUM_HARTS] & {NUM_HARTS{ev_sn_grant[slot]}});
      ev_mj_sel_line = ev_mj_sel_line |
          (ev_line_q[slot*LINE_W+:LINE_W] & {LINE_W{ev_mj_grant[slot]}});
      ev_mj_sel_wbb = ev_mj_sel_wbb | (ev_wbb_q[slot*WBB_W+:WBB_W] & {WBB_W{ev_mj_grant[slot]}});
      ev_ed_sel_safe = ev_ed_sel_safe | (ev_ed_grant[slot] & ev_safe_req_q[slot]);
    end
  end

  // Issue data jobs
  apl_rr_arb #(
      .NUM_REQ(NUM_TRK)
  ) u_dj_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (ev_dj_req),
      .accept_i     (ev_dj_load),
      .grant_o      (ev_dj_grant),
      .grant_index_o(ev_dj_index),
      .grant_valid_o(ev_dj_any)
  );

  assign ev_dj_load = ev_dj_any && (!ev_dj_valid_q || dt_ev_djob_ready_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_dj_valid_q <= 1'b0;
    end else if (ev_dj_load) begin
      ev_dj_valid_q <= 1'b1;
    end else if (dt_ev_djob_ready_i) begin
      ev_dj_valid_q <= 1'b0;
    end
  end

  always @* begin
    ev_dj_next = {DJOB_W{1'b0}};
    if (ev_dj_sel_drop) begin
      ev_dj_next[DJF_KIND_LSB+:DJK_W] = DJK_DROP_WBB;
    end else if (ev_dj_sel_exp) begin
      ev_dj_next[DJF_KIND_LSB+:DJK_W] = DJK_EXP_WBB;
    end else begin
      ev_dj_next[DJF_KIND_LSB+:DJK_W] = DJK_RD_WBB;
    end
    ev_dj_next[DJF_TRK_LSB+:TRK_W]   = ev_dj_index;
    ev_dj_next[DJF_LINE_LSB+:LINE_W] = ev_dj_sel_line;
    ev_dj_next[DJF_WAY_LSB+:WAY_W]   = ev_dj_sel_way;
    ev_dj_next[DJF_WBB_LSB+:WBB_W]   = ev_dj_sel_wbb;
  end

  always @(posedge clk) begin
    if (ev_dj_load) begin
      ev_dj_q <= ev_dj_next;
    end
  end

  assign ev_djob_valid_o = ev_dj_valid_q;
  assign ev_djob_o = ev_dj_q;

  // Issue back-invalidation snoop jobs
  apl_rr_arb #(
      .NUM_REQ(NUM_TRK)
  ) u_sn_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (ev_sn_req),
      .accept_i     (ev_sn_load),
      .grant_o      (ev_sn_grant),
      .grant_index_o(ev_sn_index),
      .grant_valid_o(ev_sn_any)
  );

  assign ev_sn_load = ev_sn_any && (!ev_sn_valid_q || hm_ev_snp_ready_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_sn_valid_q <= 1'b0;
    end else if (ev_sn_load) begin
      ev_sn_valid_q <= 1'b1;
    end else if (hm_ev_snp_ready_i) begin
      ev_sn_valid_q <= 1'b0;
    end
  end

  always @* begin
    ev_sn_next = {SJOB_W{1'b0}};
    ev_sn_next[SJF_TRK_LSB+:TRK_W] = ev_sn_index;
    ev_sn_next[SJF_OP_LSB+:SNP_OP_W] = SNP_INVALID;
    ev_sn_next[SJF_LINE_LSB+:LINE_W] = ev_sn_sel_line;
    ev_sn_next[SJF_HARTS_LSB+:NUM_HARTS] = ev_sn_sel_harts;
  end

  always @(posedge clk) begin
    if (ev_sn_load) begin
      ev_sn_q <= ev_sn_next;
    end
  end

  assign ev_snp_valid_o = ev_sn_valid_q;
  assign ev_snp_o = ev_sn_q;

  // Issue cancels of writeback entries that got no data
  apl_rr_arb #(
      .NUM_REQ(NUM_TRK)
  ) u_mj_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (ev_mj_req),
      .accept_i     (ev_mj_load),
      .grant_o      (ev_mj_grant),
      .grant_index_o(ev_mj_index),
      .grant_valid_o(ev_mj_any)
  );

  assign ev_mj_load = ev_mj_any && (!ev_mj_valid_q || mem_ev_mjob_ready_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_mj_valid_q <= 1'b0;
    end else if (ev_mj_load) begin
      ev_mj_valid_q <= 1'b1;
    end else if (mem_ev_mjob_ready_i) begin
      ev_mj_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ev_mj_load) begin
      ev_mj_q[MJF_KIND_LSB+:MJK_W]  <= MJK_CANCEL;
      ev_mj_q[MJF_TRK_LSB+:TRK_W]   <= ev_mj_index;
      ev_mj_q[MJF_LINE_LSB+:LINE_W] <= ev_mj_sel_line;
      ev_mj_q[MJF_WBB_LSB+:WBB_W]   <= ev_mj_sel_wbb;
    end
  end

  assign ev_mjob_valid_o = ev_mj_valid_q;
  assign ev_mjob_o = ev_mj_q;

  // Report progress, one event a cycle, safe before done
  apl_rr_arb #(
      .NUM_REQ(NUM_TRK)
  ) u_ed_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (ev_ed_req),
      .accept_i     (ev_ed_any),
      .grant_o      (ev_ed_grant),
      .grant_index_o(ev_ed_index),
      .grant_valid_o(ev_ed_any)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ed_valid_q <= 1'b0;
    end else begin
      ev_ed_valid_q <= ev_ed_any;
    end
  end

  always @(posedge clk) begin
    if (ev_ed_any) begin
      ev_ed_q[EDF_KIND_LSB+:EDK_W] <= ev_ed_sel_safe ? EDK_SAFE : EDK_DONE;
      ev_ed_q[EDF_TRK_LSB+:TRK_W]  <= ev_ed_index;
    end
  end

  assign ev_edone_valid_o = ev_ed_valid_q;
  assign ev_edone_o = ev_ed_q;

endmodule
