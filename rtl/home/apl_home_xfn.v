// Home transition function

module apl_home_xfn #(
    parameter integer AMO_EN = 1
) (
    xf_op_i,
    xf_hart_i,
    xf_hit_i,
    xf_state_i,
    xf_sharers_i,
    xf_look_hit_i,
    xf_fence_miss_i,
    xf_in_mask_i,
    xf_nstate_o,
    xf_nsharers_o,
    xf_update_o,
    xf_promote_o,
    xf_alloc_o,
    xf_snp_valid_o,
    xf_snp_op_o,
    xf_snp_harts_o,
    xf_src_o,
    xf_pull_o,
    xf_resp_o,
    xf_grant_o,
    xf_ack_o,
    xf_wb_o,
    xf_flush_wait_o,
    xf_err_o,
    xf_deposit_o,
    xf_stash_o,
    xf_relocate_o,
    xf_complete_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // Request and the line as found
  input wire [REQ_OP_W-1:0] xf_op_i;
  input wire [HART_W-1:0] xf_hart_i;
  input wire xf_hit_i;
  input wire [HST_W-1:0] xf_state_i;
  input wire [NUM_HARTS-1:0] xf_sharers_i;
  input wire xf_look_hit_i;
  input wire xf_fence_miss_i;
  input wire xf_in_mask_i;

  // Row outcome
  output wire [HST_W-1:0] xf_nstate_o;
  output wire [NUM_HARTS-1:0] xf_nsharers_o;
  output wire xf_update_o;
  output wire xf_promote_o;
  output wire xf_alloc_o;

  // Plan
  output wire xf_snp_valid_o;
  output reg [SNP_OP_W-1:0] xf_snp_op_o;
  output wire [NUM_HARTS-1:0] xf_snp_harts_o;
  output wire [SRC_W-1:0] xf_src_o;
  output reg xf_pull_o;
  output wire [RK_W-1:0] xf_resp_o;
  output reg [GRANT_W-1:0] xf_grant_o;
  output reg xf_ack_o;
  output reg xf_wb_o;
  output reg xf_flush_wait_o;
  output wire xf_err_o;
  output wire xf_deposit_o;
  output reg xf_stash_o;
  output reg xf_relocate_o;
  output wire xf_complete_o;

  reg [HST_W-1:0] xf_base_nstate;
  reg [NUM_HARTS-1:0] xf_base_nsharers;
  reg xf_base_update;
  reg xf_base_promote;
  reg xf_base_alloc;
  reg xf_base_snp_valid;
  reg [NUM_HARTS-1:0] xf_base_snp_harts;
  reg [SRC_W-1:0] xf_base_src;
  reg [RK_W-1:0] xf_base_resp;
  reg xf_base_err;
  reg xf_base_deposit;

  wire [NUM_HARTS-1:0] xf_requester;
  wire [NUM_HARTS-1:0] xf_others;
  wire xf_listed;
  wire xf_no_sharers;
  wire xf_no_others;
  wire xf_in_i;
  wire xf_in_s;
  wire xf_in_e;
  wire xf_in_o;
  wire xf_in_m;
  wire xf_read;
  wire xf_atomic;
  wire xf_as_unique;

  // Decode the requester and the state
  assign xf_requester = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << xf_hart_i;
  assign xf_listed = |(xf_sharers_i & xf_requester);
  assign xf_others = xf_sharers_i & ~xf_requester;
  assign xf_no_sharers = ~|xf_sharers_i;
  assign xf_no_others = ~|xf_others;
  assign xf_in_i = !xf_hit_i || (xf_state_i == HST_I);
  assign xf_in_s = xf_hit_i && (xf_state_i == HST_S);
  assign xf_in_e = xf_hit_i && (xf_state_i == HST_E);
  assign xf_in_o = xf_hit_i && (xf_state_i == HST_O);
  assign xf_in_m = xf_hit_i && (xf_state_i == HST_M);

  // Read types, and a CleanUnique that lost its copy
  assign xf_read = (xf_op_i == REQ_READ_SHARED) ||
      (xf_op_i == REQ_READ_UNIQUE) || (xf_op_i == REQ_CLEAN_UNIQUE);
  assign xf_as_unique = (xf_op_i == REQ_READ_UNIQUE) ||
      ((xf_op_i == REQ_CLEAN_UNIQUE) && !(xf_listed && !xf_in_i));

  always @* begin
    xf_base_nstate = xf_in_i ? HST_I : xf_state_i;
    xf_base_nsharers = xf_sharers_i;
    xf_base_update = 1'b0;
    xf_base_promote = 1'b0;
    xf_base_alloc = 1'b0;
    xf_base_snp_valid = 1'b0;
    xf_snp_op_o = SNP_INVALID;
    xf_base_snp_harts = {NUM_HARTS{1'b0}};
    xf_base_src = SRC_NONE;
    xf_pull_o = 1'b0;
    xf_base_resp = RK_COMP;
    xf_grant_o = GRANT_NONE;
    xf_ack_o = 1'b0;
    xf_wb_o = 1'b0;
    xf_flush_wait_o = 1'b0;
    xf_base_err = 1'b0;
    xf_base_deposit = 1'b0;
    xf_stash_o = 1'b0;
    xf_relocate_o = 1'b0;

    if (xf_fence_miss_i) begin
      // A miss in a fenced set may be the damaged line, so it is refused
      xf_base_err = 1'b1;
      if (xf_read) begin
        xf_base_resp = RK_COMP_DATA;
        xf_ack_o = 1'b1;
      end
    end else if (xf_read && xf_in_i) begin
      // Miss of a read allocates and fills from memory
      xf_base_alloc = 1'b1;
      xf_base_src = SRC_MEM;
      xf_base_resp = RK_COMP_DATA;
      xf_grant_o = GRANT_E;
      xf_ack_o = 1'b1;
      xf_base_nstate = HST_E;
      xf_base_nsharers = xf_requester;
    end else if (xf_op_i == REQ_READ_SHARED) begin
      xf_base_update = 1'b1;
      xf_base_promote = 1'b1;
      xf_ack_o = 1'b1;
      xf_base_src = SRC_ARRAY;
      xf_base_resp = RK_COMP_DATA;
      if (xf_in_s && xf_no_sharers) begin
        xf_grant_o = GRANT_E;
        xf_base_nstate = HST_E;
        xf_base_nsharers = xf_requester;
      end else if (xf_in_e && !xf_listed) begin
        xf_base_snp_valid = 1'b1;
        xf_snp_op_o = SNP_SHARED_FWD;
        xf_base_snp_harts = xf_sharers_i;
        xf_base_src = SRC_FWD;
        xf_base_resp = RK_NONE;
        xf_base_deposit = 1'b1;
        xf_base_nstate = HST_O;
        xf_base_nsharers = xf_sharers_i | xf_requester;
      end else if (xf_in_e) begin
        // Owner reading its own line is outside the protocol, so grant M
        xf_grant_o = GRANT_M;
        xf_base_nsharers = xf_requester;
      end else if (xf_in_m) begin
        xf_grant_o = GRANT_S;
        xf_base_nstate = HST_O;
        xf_base_nsharers = xf_requester;
      end else begin
        xf_grant_o = GRANT_S;
        xf_base_nsharers = xf_sharers_i | xf_requester;
      end
    end else if (xf_as_unique) begin
      xf_base_update = 1'b1;
      xf_base_promote = 1'b1;
      xf_ack_o = 1'b1;
      xf_base_src = SRC_ARRAY;
      xf_base_resp = RK_COMP_DATA;
      xf_base_nstate = HST_E;
      xf_base_nsharers = xf_requester;
      if (xf_in_e && !xf_listed) begin
        xf_base_snp_valid = 1'b1;
        xf_snp_op_o = SNP_UNIQUE_FWD;
        xf_base_snp_harts = xf_sharers_i;
        xf_base_src = SRC_FWD;
        xf_base_resp = RK_NONE;
      end else if (xf_in_s) begin
        xf_grant_o = GRANT_E;
        xf_base_snp_valid = !xf_no_others;
        xf_base_snp_harts = xf_others;
      end else if (xf_in_o) begin
        xf_grant_o = GRANT_M;
        xf_base_snp_valid = !xf_no_others;
        xf_base_snp_harts = xf_others;
      end else begin
        xf_grant_o = GRANT_M;
      end
    end else if (xf_op_i == REQ_CLEAN_UNIQUE) begin
      // Dataless upgrade of a listed requester
      xf_base_update = 1'b1;
      xf_base_promote = 1'b1;
      xf_ack_o = 1'b1;
      xf_grant_o = xf_in_o ? GRANT_M : GRANT_E;
      xf_base_snp_valid = !xf_no_others;
      xf_base_snp_harts = xf_others;
      xf_base_nstate = HST_E;
      xf_base_nsharers = xf_requester;
    end else if ((xf_op_i == REQ_WRITE_BACK) && xf_in_e && xf_listed) begin
      xf_base_update = 1'b1;
      xf_pull_o = 1'b1;
      xf_base_nstate = HST_M;
      xf_base_nsharers = {NUM_HARTS{1'b0}};
    end else if ((xf_op_i == REQ_WRITE_BACK) || (xf_op_i == REQ_EVICT_CLEAN)) begin
      // Clean eviction, or a stale request that changes nothing
      if (xf_listed && !xf_in_i) begin
        xf_base_update   = 1'b1;
        xf_base_nsharers = xf_others;
        if (xf_in_e) begin
          xf_base_nstate = HST_S;
        end else if (xf_in_o && xf_no_others) begin
          xf_base_nstate = HST_M;
        end
      end
    end else if (xf_op_i == REQ_CLEAN_SHARED) begin
      xf_base_update  = !xf_in_i;
      xf_flush_wait_o = xf_look_hit_i;
      if (xf_in_e) begin
        xf_base_snp_valid = 1'b1;
        xf_snp_op_o = SNP_CLEAN;
        xf_base_snp_harts = xf_sharers_i;
        xf_base_deposit = 1'b1;
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
        xf_base_nstate = HST_S;
      end else if (xf_in_o || xf_in_m) begin
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
        xf_base_nstate = HST_S;
      end
    end else if (xf_op_i == REQ_CLEAN_INVALID) begin
      xf_base_update = !xf_in_i;
      xf_flush_wait_o = xf_look_hit_i;
      xf_base_nstate = HST_I;
      xf_base_nsharers = {NUM_HARTS{1'b0}};
      xf_base_snp_valid = !xf_no_sharers && !xf_in_i;
      xf_base_snp_harts = xf_in_i ? {NUM_HARTS{1'b0}} : xf_sharers_i;
      if (xf_in_e) begin
        xf_base_deposit = 1'b1;
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
      end else if (xf_in_o || xf_in_m) begin
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
      end
    end else if (xf_op_i == REQ_MAKE_INVALID) begin
      xf_base_update = !xf_in_i;
      xf_flush_wait_o = xf_look_hit_i;
      xf_base_nstate = HST_I;
      xf_base_nsharers = {NUM_HARTS{1'b0}};
      xf_base_snp_valid = !xf_no_sharers && !xf_in_i;
      xf_snp_op_o = SNP_MAKE_INVALID;
      xf_base_snp_harts = xf_in_i ? {NUM_HARTS{1'b0}} : xf_sharers_i;
    end else if (xf_op_i == REQ_STASH) begin
      xf_stash_o = 1'b1;
      xf_pull_o = 1'b1;
      xf_base_nstate = HST_M;
      xf_base_nsharers = {NUM_HARTS{1'b0}};
      xf_base_snp_valid = !xf_in_i && !xf_no_sharers;
      xf_snp_op_o = SNP_MAKE_INVALID;
      xf_base_snp_harts = xf_in_i ? {NUM_HARTS{1'b0}} : xf_sharers_i;
      if (xf_in_i) begin
        xf_base_alloc = 1'b1;
      end else if (!xf_in_mask_i) begin
        // A hit outside the target's ways moves into a new way of its mask
        xf_base_alloc = 1'b1;
        xf_relocate_o = 1'b1;
      end else begin
        xf_base_update  = 1'b1;
        xf_base_promote = 1'b1;
      end
    end else begin
      // Undefined opcodes are refused
      xf_base_err = 1'b1;
    end
  end

  // Plan of an Atomic, over the base plan, which refuses it as an undefined opcode
  generate
    if (AMO_EN != 0) begin : g_atomic
      reg [HST_W-1:0] am_nstate;
      reg [NUM_HARTS-1:0] am_nsharers;
      reg am_update;
      reg am_promote;
      reg am_alloc;
      reg am_snp_valid;
      reg [NUM_HARTS-1:0] am_snp_harts;
      reg [SRC_W-1:0] am_src;
      reg am_deposit;
      wire am_plan;

      assign xf_atomic = (xf_op_i == REQ_ATOMIC);

      // Take the line as M with no holder, so the requester gets no copy
      always @* begin
        am_nstate = HST_M;
        am_nsharers = {NUM_HARTS{1'b0}};
        am_update = 1'b0;
        am_promote = 1'b0;
        am_alloc = 1'b0;
        am_snp_valid = 1'b0;
        am_snp_harts = {NUM_HARTS{1'b0}};
        am_src = SRC_NONE;
        am_deposit = 1'b0;
        if (xf_in_i) begin
          am_alloc = 1'b1;
          am_src   = SRC_MEM;
        end else begin
          am_update = 1'b1;
          am_promote = 1'b1;
          am_snp_valid = !xf_no_sharers;
          am_snp_harts = xf_sharers_i;
          am_deposit = xf_in_e;
        end
      end

      // Keep the base plan of a fenced miss, which only answers with the error
      assign am_plan = xf_atomic && !xf_fence_miss_i;
      assign xf_nstate_o = am_plan ? am_nstate : xf_base_nstate;
      assign xf_nsharers_o = am_plan ? am_nsharers : xf_base_nsharers;
      assign xf_update_o = am_plan ? am_update : xf_base_update;
      assign xf_promote_o = am_plan ? am_promote : xf_base_promote;
      assign xf_alloc_o = am_plan ? am_alloc : xf_base_alloc;
      assign xf_snp_valid_o = am_plan ? am_snp_valid : xf_base_snp_valid;
      assign xf_snp_harts_o = am_plan ? am_snp_harts : xf_base_snp_harts;
      assign xf_src_o = am_plan ? am_src : xf_base_src;
      assign xf_deposit_o = am_plan ? am_deposit : xf_base_deposit;
      assign xf_resp_o = xf_atomic ? RK_ATOMIC : xf_base_resp;
      assign xf_err_o = !am_plan && xf_base_err;
    end else begin : g_no_atomic
      assign xf_atomic = 1'b0;
      assign xf_nstate_o = xf_base_nstate;
      assign xf_nsharers_o = xf_base_nsharers;
      assign xf_update_o = xf_base_update;
      assign xf_promote_o = xf_base_promote;
      assign xf_alloc_o = xf_base_alloc;
      assign xf_snp_valid_o = xf_base_snp_valid;
      assign xf_snp_harts_o = xf_base_snp_harts;
      assign xf_src_o = xf_base_src;
      assign xf_deposit_o = xf_base_deposit;
      assign xf_resp_o = xf_base_resp;
      assign xf_err_o = xf_base_err;
    end
  endgenerate

  // Nothing left for a tracker to do. An atomic always waits for its operand.
  assign xf_complete_o = !xf_snp_valid_o && !xf_pull_o && !xf_wb_o && !xf_flush_wait_o &&
      !xf_alloc_o && !xf_ack_o && (xf_src_o == SRC_NONE) && (xf_resp_o != RK_COMP_DATA) && !xf_atomic;

endmodule
