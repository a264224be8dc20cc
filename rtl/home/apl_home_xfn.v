// Home transition function

module apl_home_xfn (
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
  output reg [HST_W-1:0] xf_nstate_o;
  output reg [NUM_HARTS-1:0] xf_nsharers_o;
  output reg xf_update_o;
  output reg xf_promote_o;
  output reg xf_alloc_o;

  // Plan
  output reg xf_snp_valid_o;
  output reg [SNP_OP_W-1:0] xf_snp_op_o;
  output reg [NUM_HARTS-1:0] xf_snp_harts_o;
  output reg [SRC_W-1:0] xf_src_o;
  output reg xf_pull_o;
  output reg [RK_W-1:0] xf_resp_o;
  output reg [GRANT_W-1:0] xf_grant_o;
  output reg xf_ack_o;
  output reg xf_wb_o;
  output reg xf_flush_wait_o;
  output reg xf_err_o;
  output reg xf_deposit_o;
  output reg xf_stash_o;
  output reg xf_relocate_o;
  output wire xf_complete_o;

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
  assign xf_atomic = (xf_op_i == REQ_ATOMIC);
  assign xf_as_unique = (xf_op_i == REQ_READ_UNIQUE) ||
      ((xf_op_i == REQ_CLEAN_UNIQUE) && !(xf_listed && !xf_in_i));

  always @* begin
    xf_nstate_o = xf_in_i ? HST_I : xf_state_i;
    xf_nsharers_o = xf_sharers_i;
    xf_update_o = 1'b0;
    xf_promote_o = 1'b0;
    xf_alloc_o = 1'b0;
    xf_snp_valid_o = 1'b0;
    xf_snp_op_o = SNP_INVALID;
    xf_snp_harts_o = {NUM_HARTS{1'b0}};
    xf_src_o = SRC_NONE;
    xf_pull_o = 1'b0;
    xf_resp_o = RK_COMP;
    xf_grant_o = GRANT_NONE;
    xf_ack_o = 1'b0;
    xf_wb_o = 1'b0;
    xf_flush_wait_o = 1'b0;
    xf_err_o = 1'b0;
    xf_deposit_o = 1'b0;
    xf_stash_o = 1'b0;
    xf_relocate_o = 1'b0;

    if (xf_fence_miss_i) begin
      // A miss in a fenced set may be the damaged line, so it is refused
      xf_err_o = 1'b1;
      if (xf_read) begin
        xf_resp_o = RK_COMP_DATA;
        xf_ack_o  = 1'b1;
      end else if (xf_atomic) begin
        xf_resp_o = RK_ATOMIC;
      end
    end else if (xf_read && xf_in_i) begin
      // Miss of a read allocates and fills from memory
      xf_alloc_o = 1'b1;
      xf_src_o = SRC_MEM;
      xf_resp_o = RK_COMP_DATA;
      xf_grant_o = GRANT_E;
      xf_ack_o = 1'b1;
      xf_nstate_o = HST_E;
      xf_nsharers_o = xf_requester;
    end else if (xf_op_i == REQ_READ_SHARED) begin
      xf_update_o = 1'b1;
      xf_promote_o = 1'b1;
      xf_ack_o = 1'b1;
      xf_src_o = SRC_ARRAY;
      xf_resp_o = RK_COMP_DATA;
      if (xf_in_s && xf_no_sharers) begin
        xf_grant_o = GRANT_E;
        xf_nstate_o = HST_E;
        xf_nsharers_o = xf_requester;
      end else if (xf_in_e && !xf_listed) begin
        xf_snp_valid_o = 1'b1;
        xf_snp_op_o = SNP_SHARED_FWD;
        xf_snp_harts_o = xf_sharers_i;
        xf_src_o = SRC_FWD;
        xf_resp_o = RK_NONE;
        xf_deposit_o = 1'b1;
        xf_nstate_o = HST_O;
        xf_nsharers_o = xf_sharers_i | xf_requester;
      end else if (xf_in_e) begin
        // Owner reading its own line is outside the protocol, so grant M
        xf_grant_o = GRANT_M;
        xf_nsharers_o = xf_requester;
      end else if (xf_in_m) begin
        xf_grant_o = GRANT_S;
        xf_nstate_o = HST_O;
        xf_nsharers_o = xf_requester;
      end else begin
        xf_grant_o = GRANT_S;
        xf_nsharers_o = xf_sharers_i | xf_requester;
      end
    end else if (xf_as_unique) begin
      xf_update_o = 1'b1;
      xf_promote_o = 1'b1;
      xf_ack_o = 1'b1;
      xf_src_o = SRC_ARRAY;
      xf_resp_o = RK_COMP_DATA;
      xf_nstate_o = HST_E;
      xf_nsharers_o = xf_requester;
      if (xf_in_e && !xf_listed) begin
        xf_snp_valid_o = 1'b1;
        xf_snp_op_o = SNP_UNIQUE_FWD;
        xf_snp_harts_o = xf_sharers_i;
        xf_src_o = SRC_FWD;
        xf_resp_o = RK_NONE;
      end else if (xf_in_s) begin
        xf_grant_o = GRANT_E;
        xf_snp_valid_o = !xf_no_others;
        xf_snp_harts_o = xf_others;
      end else if (xf_in_o) begin
        xf_grant_o = GRANT_M;
        xf_snp_valid_o = !xf_no_others;
        xf_snp_harts_o = xf_others;
      end else begin
        xf_grant_o = GRANT_M;
      end
    end else if (xf_op_i == REQ_CLEAN_UNIQUE) begin
      // Dataless upgrade of a listed requester
      xf_update_o = 1'b1;
      xf_promote_o = 1'b1;
      xf_ack_o = 1'b1;
      xf_grant_o = xf_in_o ? GRANT_M : GRANT_E;
      xf_snp_valid_o = !xf_no_others;
      xf_snp_harts_o = xf_others;
      xf_nstate_o = HST_E;
      xf_nsharers_o = xf_requester;
    end else if ((xf_op_i == REQ_WRITE_BACK) && xf_in_e && xf_listed) begin
      xf_update_o = 1'b1;
      xf_pull_o = 1'b1;
      xf_nstate_o = HST_M;
      xf_nsharers_o = {NUM_HARTS{1'b0}};
    end else if ((xf_op_i == REQ_WRITE_BACK) || (xf_op_i == REQ_EVICT_CLEAN)) begin
      // Clean eviction, or a stale request that changes nothing
      if (xf_listed && !xf_in_i) begin
        xf_update_o   = 1'b1;
        xf_nsharers_o = xf_others;
        if (xf_in_e) begin
          xf_nstate_o = HST_S;
        end else if (xf_in_o && xf_no_others) begin
          xf_nstate_o = HST_M;
        end
      end
    end else if (xf_op_i == REQ_CLEAN_SHARED) begin
      xf_update_o = !xf_in_i;
      xf_flush_wait_o = xf_look_hit_i;
      if (xf_in_e) begin
        xf_snp_valid_o = 1'b1;
        xf_snp_op_o = SNP_CLEAN;
        xf_snp_harts_o = xf_sharers_i;
        xf_deposit_o = 1'b1;
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
        xf_nstate_o = HST_S;
      end else if (xf_in_o || xf_in_m) begin
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
        xf_nstate_o = HST_S;
      end
    end else if (xf_op_i == REQ_CLEAN_INVALID) begin
      xf_update_o = !xf_in_i;
      xf_flush_wait_o = xf_look_hit_i;
      xf_nstate_o = HST_I;
      xf_nsharers_o = {NUM_HARTS{1'b0}};
      xf_snp_valid_o = !xf_no_sharers && !xf_in_i;
      xf_snp_harts_o = xf_in_i ? {NUM_HARTS{1'b0}} : xf_sharers_i;
      if (xf_in_e) begin
        xf_deposit_o = 1'b1;
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
      end else if (xf_in_o || xf_in_m) begin
        xf_wb_o = 1'b1;
        xf_flush_wait_o = 1'b1;
      end
    end else if (xf_op_i == REQ_MAKE_INVALID) begin
      xf_update_o = !xf_in_i;
      xf_flush_wait_o = xf_look_hit_i;
      xf_nstate_o = HST_I;
      xf_nsharers_o = {NUM_HARTS{1'b0}};
      xf_snp_valid_o = !xf_no_sharers && !xf_in_i;
      xf_snp_op_o = SNP_MAKE_INVALID;
      xf_snp_harts_o = xf_in_i ? {NUM_HARTS{1'b0}} : xf_sharers_i;
    end else if (xf_op_i == REQ_STASH) begin
      xf_stash_o = 1'b1;
      xf_pull_o = 1'b1;
      xf_nstate_o = HST_M;
      xf_nsharers_o = {NUM_HARTS{1'b0}};
      xf_snp_valid_o = !xf_in_i && !xf_no_sharers;
      xf_snp_op_o = SNP_MAKE_INVALID;
      xf_snp_harts_o = xf_in_i ? {NUM_HARTS{1'b0}} : xf_sharers_i;
      if (xf_in_i) begin
        xf_alloc_o = 1'b1;
      end else if (!xf_in_mask_i) begin
        // A hit outside the target's ways moves into a new way of its mask
        xf_alloc_o = 1'b1;
        xf_relocate_o = 1'b1;
      end else begin
        xf_update_o  = 1'b1;
        xf_promote_o = 1'b1;
      end
    end else if (xf_atomic) begin
      // The slice takes the line as M with no holder, and the requester gets no copy
      xf_resp_o = RK_ATOMIC;
      xf_nstate_o = HST_M;
      xf_nsharers_o = {NUM_HARTS{1'b0}};
      if (xf_in_i) begin
        xf_alloc_o = 1'b1;
        xf_src_o   = SRC_MEM;
      end else begin
        xf_update_o = 1'b1;
        xf_promote_o = 1'b1;
        xf_snp_valid_o = !xf_no_sharers;
        xf_snp_harts_o = xf_sharers_i;
        xf_deposit_o = xf_in_e;
      end
    end else begin
      // Undefined opcodes are refused
      xf_err_o = 1'b1;
    end
  end

  // Nothing left for a tracker to do. An atomic always waits for its operand.
  assign xf_complete_o = !xf_snp_valid_o && !xf_pull_o && !xf_wb_o && !xf_flush_wait_o &&
      !xf_alloc_o && !xf_ack_o && (xf_src_o == SRC_NONE) && (xf_resp_o != RK_COMP_DATA) && !xf_atomic;

endmodule
