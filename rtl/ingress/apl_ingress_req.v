// Request decode, tracker reservation and refusal

module apl_ingress_req #(
    parameter integer STASH_EN = 1,
    parameter integer QUOTA_EN = 1,
    parameter integer AMO_EN   = 1
) (
    clk,
    rst_n,
    ig_head_valid_i,
    ig_head_flit_i,
    ig_head_pop_o,
    ig_decode_o,
    cfg_hart_part_i,
    trk_free_i,
    trk_free_any_i,
    trk_free_id_i,
    evt_free_i,
    evt_free_id_i,
    trk_part_full_i,
    trk_hart_owed_i,
    ig_take_o,
    ig_take_granted_o,
    ig_take_part_o,
    ig_take_hart_o,
    ig_take_line_o,
    ig_evt_take_o,
    ig_refuse_o,
    ig_refuse_hart_o,
    ig_refuse_part_o,
    ig_req_valid_o,
    tp_req_ready_i,
    ig_req_o,
    ig_own_valid_o,
    ig_own_ready_i,
    ig_own_flit_o,
    ig_amo_attr_valid_o,
    ig_amo_attr_trk_o,
    ig_amo_attr_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  input wire clk;
  input wire rst_n;

  // REQ buffer head
  input wire ig_head_valid_i;
  input wire [REQ_FLIT_W-1:0] ig_head_flit_i;
  output wire ig_head_pop_o;
  output wire ig_decode_o;

  input wire [NUM_HARTS*PART_W-1:0] cfg_hart_part_i;

  // Tracker reservation
  input wire trk_free_i;
  input wire trk_free_any_i;
  input wire [TRK_W-1:0] trk_free_id_i;
  input wire evt_free_i;
  input wire [TRK_W-1:0] evt_free_id_i;
  input wire [NUM_PARTS-1:0] trk_part_full_i;
  input wire [NUM_HARTS-1:0] trk_hart_owed_i;
  output wire ig_take_o;
  output wire ig_take_granted_o;
  output wire [PART_W-1:0] ig_take_part_o;
  output wire [HART_W-1:0] ig_take_hart_o;
  output wire [LINE_W-1:0] ig_take_line_o;
  output wire ig_evt_take_o;
  output wire ig_refuse_o;
  output wire [HART_W-1:0] ig_refuse_hart_o;
  output wire [PART_W-1:0] ig_refuse_part_o;

  // New operations to the tag pipeline
  output wire ig_req_valid_o;
  input wire tp_req_ready_i;
  output wire [OP_W-1:0] ig_req_o;

  // Own responses (RetryAck and Comp)
  output wire ig_own_valid_o;
  input wire ig_own_ready_i;
  output wire [RSPO_FLIT_W-1:0] ig_own_flit_o;

  // Atomic attributes, written with the tracker take
  output wire ig_amo_attr_valid_o;
  output wire [TRK_W-1:0] ig_amo_attr_trk_o;
  output wire [AMO_ATTR_W-1:0] ig_amo_attr_o;

  // Output queues judge their space from registered state, so a decision never waits on ready
  localparam integer OUT_DEPTH = 2;
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Fields of the REQ buffer head
  wire [REQ_OP_W-1:0] ig_op_d0;
  wire [HART_W-1:0] ig_hart_d0;
  wire [HART_W-1:0] ig_target_d0;
  wire [MASK_W-1:0] ig_new_mask_d0;
  wire [PART_W-1:0] ig_part_d0;
  wire [PART_W-1:0] ig_target_part_d0;
  wire [PART_W-1:0] ig_part_now_d1;
  wire [PART_W-1:0] ig_target_part_now_d1;
  wire [MASK_W-1:0] ig_hart_mask_d0;
  wire [MASK_W-1:0] ig_target_mask_d0;
  reg ig_known_d0;
  wire ig_is_stash_d0;
  wire ig_is_mask_d0;
  wire ig_is_err_d0;
  wire [AMO_OP_W-1:0] ig_amo_op_d0;
  wire [AMO_SIZE_W-1:0] ig_amo_size_d0;
  wire [LINE_OFFSET_W-1:0] ig_amo_offset_d0;
  wire ig_is_amo_d0;
  wire ig_amo_op_ok_d0;
  wire ig_amo_size_ok_d0;
  wire ig_amo_aligned_d0;
  wire ig_amo_bad_d0;

  // Decision stage
  reg ig_valid_d1;
  reg [REQ_OP_W-1:0] ig_op_d1;
  reg [HART_W-1:0] ig_hart_d1;
  reg [TXN_W-1:0] ig_txn_d1;
  reg [LINE_W-1:0] ig_line_d1;
  reg ig_granted_d1;
  reg [HART_W-1:0] ig_target_d1;
  reg [PART_W-1:0] ig_part_d1;
  reg [PART_W-1:0] ig_apart_d1;
  reg [MASK_W-1:0] ig_mask_d1;
  reg ig_is_mask_d1;
  reg ig_is_stash_d1;
  reg ig_is_err_d1;
  reg ig_is_evict_d1;
  reg ig_mask_zero_d1;
  reg ig_is_amo_d1;
  reg [AMO_ATTR_W-1:0] ig_amo_attr_d1;

  wire ig_owed_d1;
  wire ig_full_d1;
  wire ig_out_space;
  wire ig_own_space;
  wire ig_mask_refuse_d1;
  wire ig_mask_apply_d1;
  wire ig_quota_refuse_d1;
  wire ig_fire_d1;
  wire ig_load_d1;
  wire ig_mask_wr;
  wire ig_own_push;
  wire [OUT_COUNT_W-1:0] ig_req_out_count;
  wire [OUT_COUNT_W-1:0] ig_own_out_count;
  reg ig_fire_take_d1;
  reg ig_fire_evt_d1;
  reg ig_fire_own_d1;
  reg ig_own_retry_d1;
  reg ig_own_err_d1;

  wire [OP_W-1:0] ig_op_rec_d1;
  wire [RSPO_FLIT_W-1:0] ig_own_rec_d1;

  // Split the head flit
  assign ig_op_d0 = ig_head_flit_i[REQF_OP_LSB+:REQ_OP_W];
  assign ig_hart_d0 = ig_head_flit_i[REQF_HART_LSB+:HART_W];
  assign ig_target_d0 = ig_head_flit_i[REQF_TARGET_LSB+:HART_W];
  assign ig_new_mask_d0 = ig_head_flit_i[REQF_MASK_LSB+:MASK_W];
  assign ig_amo_op_d0 = ig_head_flit_i[REQF_AMO_OP_LSB+:AMO_OP_W];
  assign ig_amo_size_d0 = ig_head_flit_i[REQF_AMO_SIZE_LSB+:AMO_SIZE_W];
  assign ig_amo_offset_d0 = ig_head_flit_i[REQF_AMO_OFFSET_LSB+:LINE_OFFSET_W];

  // Classify the opcode
  always @(*) begin
    case (ig_op_d0)
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_WRITE_BACK, REQ_EVICT_CLEAN,
          REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_STASH, REQ_MASK_UPDATE,
          REQ_ATOMIC:
      ig_known_d0 = 1'b1;
      default: ig_known_d0 = 1'b0;
    endcase
  end

  assign ig_is_stash_d0 = (ig_op_d0 == REQ_STASH);
  assign ig_is_mask_d0 = (ig_op_d0 == REQ_MASK_UPDATE);
  assign ig_is_amo_d0 = (ig_op_d0 == REQ_ATOMIC);

  // Check the atomic fields
  assign ig_amo_op_ok_d0 = (ig_amo_op_d0 <= AMO_MAXU);
  assign ig_amo_size_ok_d0 = (ig_amo_size_d0 == AMO_SIZE_4) || (ig_amo_size_d0 == AMO_SIZE_8);
  assign ig_amo_aligned_d0 = (ig_amo_offset_d0[1:0] == 2'b00) &&
      !((ig_amo_size_d0 == AMO_SIZE_8) && ig_amo_offset_d0[2]);
  assign ig_amo_bad_d0 = (AMO_EN == 0) || !ig_amo_op_ok_d0 || !ig_amo_size_ok_d0 || !ig_amo_aligned_d0;

  assign ig_is_err_d0 = !ig_known_d0 || (ig_is_stash_d0 && (STASH_EN == 0)) ||
      (ig_is_amo_d0 && ig_amo_bad_d0);

  // Look up partitions and masks
  assign ig_part_d0 = cfg_hart_part_i[ig_hart_d0*PART_W+:PART_W];
  assign ig_target_part_d0 = cfg_hart_part_i[ig_target_d0*PART_W+:PART_W];

  apl_ingress_mask u_mask (
      .clk                (clk),
      .rst_n              (rst_n),
      .ig_mask_wr_i       (ig_mask_wr),
      .ig_mask_wr_hart_i  (ig_hart_d1),
      .ig_mask_wr_data_i  (ig_mask_d1),
      .ig_mask_rd_hart_i  (ig_hart_d0),
      .ig_mask_rd_target_i(ig_target_d0),
      .ig_mask_rd_hart_o  (ig_hart_mask_d0),
      .ig_mask_rd_target_o(ig_target_mask_d0)
  );

  // Advance the decision stage
  assign ig_load_d1 = !ig_valid_d1 || ig_fire_d1;
  assign ig_head_pop_o = ig_head_valid_i && ig_load_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_valid_d1 <= 1'b0;
    end else if (ig_load_d1) begin
      ig_valid_d1 <= ig_head_valid_i;
    end
  end

  // A MaskUpdate keeps its new mask in the mask field, every other request its own way mask
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_op_d1 <= REQ_READ_SHARED;
      ig_hart_d1 <= {HART_W{1'b0}};
      ig_txn_d1 <= {TXN_W{1'b0}};
      ig_line_d1 <= {LINE_W{1'b0}};
      ig_granted_d1 <= 1'b0;
      ig_target_d1 <= {HART_W{1'b0}};
      ig_mask_d1 <= {MASK_W{1'b0}};
      ig_is_mask_d1 <= 1'b0;
      ig_is_stash_d1 <= 1'b0;
      ig_is_err_d1 <= 1'b0;
      ig_is_evict_d1 <= 1'b0;
      ig_mask_zero_d1 <= 1'b0;
      ig_is_amo_d1 <= 1'b0;
      ig_amo_attr_d1 <= {AMO_ATTR_W{1'b0}};
    end else if (ig_head_pop_o) begin
      ig_op_d1 <= ig_op_d0;
      ig_hart_d1 <= ig_hart_d0;
      ig_txn_d1 <= ig_head_flit_i[REQF_TXN_LSB+:TXN_W];
      ig_line_d1 <= ig_head_flit_i[REQF_LINE_LSB+:LINE_W];
      ig_granted_d1 <= ig_head_flit_i[REQF_GRANTED_LSB];
      ig_target_d1 <= ig_target_d0;
      ig_mask_d1 <= ig_is_mask_d0 ? ig_new_mask_d0 :
          ig_is_stash_d0 ? ig_target_mask_d0 : ig_hart_mask_d0;
      ig_is_mask_d1 <= ig_is_mask_d0;
      ig_is_stash_d1 <= ig_is_stash_d0;
      ig_is_err_d1 <= ig_is_err_d0;
      ig_is_evict_d1 <= (ig_op_d0 == REQ_EVICT_CLEAN) || (ig_op_d0 == REQ_WRITE_BACK);
      ig_mask_zero_d1 <= (ig_new_mask_d0 == {MASK_W{1'b0}});
      ig_is_amo_d1 <= ig_is_amo_d0;
      ig_amo_attr_d1[AMF_OP_LSB+:AMO_OP_W] <= ig_amo_op_d0;
      ig_amo_attr_d1[AMF_SIZE_LSB+:AMO_SIZE_W] <= ig_amo_size_d0;
      ig_amo_attr_d1[AMF_OFFSET_LSB+:LINE_OFFSET_W] <= ig_amo_offset_d0;
    end
  end

  // Refresh the partitions while a request waits, so a new map reaches it within a cycle
  assign ig_part_now_d1 = cfg_hart_part_i[ig_hart_d1*PART_W+:PART_W];
  assign ig_target_part_now_d1 = cfg_hart_part_i[ig_target_d1*PART_W+:PART_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_part_d1  <= {PART_W{1'b0}};
      ig_apart_d1 <= {PART_W{1'b0}};
    end else if (ig_head_pop_o) begin
      ig_part_d1  <= ig_part_d0;
      ig_apart_d1 <= ig_is_stash_d0 ? ig_target_part_d0 : ig_part_d0;
    end else if (ig_valid_d1) begin
      ig_part_d1  <= ig_part_now_d1;
      ig_apart_d1 <= ig_is_stash_d1 ? ig_target_part_now_d1 : ig_part_now_d1;
    end
  end

  // Owed state, which shows every refusal and granted resend of earlier cycles
  assign ig_owed_d1 = trk_hart_owed_i[ig_hart_d1];
  assign ig_full_d1 = (QUOTA_EN != 0) && trk_part_full_i[ig_part_d1];

  assign ig_mask_refuse_d1 = !ig_mask_zero_d1 && ig_owed_d1;
  assign ig_mask_apply_d1 = ig_is_mask_d1 && !ig_mask_zero_d1 && !ig_owed_d1;
  assign ig_quota_refuse_d1 = !ig_granted_d1 && !ig_is_evict_d1 && ig_full_d1;

  // Decide the head request. A zero mask gets its error Comp even from a hart that owes a
  // request, and a quota refusal needs no free tracker, so other partitions keep moving.
  // EvictClean and WriteBack wait only for an eviction tracker.
  always @(*) begin
    ig_fire_take_d1 = 1'b0;
    ig_fire_evt_d1  = 1'b0;
    ig_fire_own_d1  = 1'b0;
    ig_own_retry_d1 = 1'b0;
    ig_own_err_d1   = 1'b0;
    if (ig_is_err_d1) begin
      ig_fire_own_d1 = ig_own_space;
      ig_own_err_d1  = 1'b1;
    end else if (ig_is_mask_d1) begin
      ig_fire_own_d1  = ig_own_space;
      ig_own_retry_d1 = ig_mask_refuse_d1;
      ig_own_err_d1   = ig_mask_zero_d1;
    end else if (ig_is_evict_d1) begin
      ig_fire_evt_d1 = evt_free_i && ig_out_space;
    end else if (ig_granted_d1) begin
      ig_fire_take_d1 = trk_free_any_i && ig_out_space;
    end else if (ig_quota_refuse_d1) begin
      ig_fire_own_d1  = ig_own_space;
      ig_own_retry_d1 = 1'b1;
    end else begin
      ig_fire_take_d1 = trk_free_i && ig_out_space;
    end
  end

  assign ig_fire_d1 = ig_valid_d1 && (ig_fire_take_d1 || ig_fire_evt_d1 || ig_fire_own_d1);
  assign ig_mask_wr = ig_valid_d1 && ig_fire_own_d1 && ig_mask_apply_d1;
  assign ig_own_push = ig_valid_d1 && ig_fire_own_d1;

  assign ig_decode_o = ig_fire_d1;

  // Reserve or refuse
  assign ig_take_o = ig_valid_d1 && ig_fire_take_d1;
  assign ig_take_granted_o = ig_granted_d1;
  assign ig_take_part_o = ig_part_d1;
  assign ig_take_hart_o = ig_hart_d1;
  assign ig_take_line_o = ig_line_d1;
  assign ig_evt_take_o = ig_valid_d1 && ig_fire_evt_d1;

  // Hand a valid atomic's fields to its operand store entry
  assign ig_amo_attr_valid_o = ig_take_o && ig_is_amo_d1;
  assign ig_amo_attr_trk_o = trk_free_id_i;
  assign ig_amo_attr_o = ig_amo_attr_d1;

  // A refused MaskUpdate is not owed, so only quota refusals are reported
  assign ig_refuse_o = ig_valid_d1 && ig_fire_own_d1 && ig_own_retry_d1 && !ig_is_mask_d1;
  assign ig_refuse_hart_o = ig_hart_d1;
  assign ig_refuse_part_o = ig_part_d1;

  // Build the pipeline operation
  assign ig_op_rec_d1[OPF_KIND_LSB+:OPK_W] = OPK_NEW;
  assign ig_op_rec_d1[OPF_OP_LSB+:REQ_OP_W] = ig_op_d1;
  assign ig_op_rec_d1[OPF_HART_LSB+:HART_W] = ig_hart_d1;
  assign ig_op_rec_d1[OPF_TXN_LSB+:TXN_W] = ig_txn_d1;
  assign ig_op_rec_d1[OPF_LINE_LSB+:LINE_W] = ig_line_d1;
  assign ig_op_rec_d1[OPF_GRANTED_LSB] = ig_granted_d1;
  assign ig_op_rec_d1[OPF_TARGET_LSB+:HART_W] = ig_target_d1;
  assign ig_op_rec_d1[OPF_PART_LSB+:PART_W] = ig_part_d1;
  assign ig_op_rec_d1[OPF_APART_LSB+:PART_W] = ig_apart_d1;
  assign ig_op_rec_d1[OPF_MASK_LSB+:MASK_W] = ig_mask_d1;
  assign ig_op_rec_d1[OPF_TRK_LSB+:TRK_W] = ig_is_evict_d1 ? evt_free_id_i : trk_free_id_i;
  assign ig_op_rec_d1[OPF_WAY_LSB+:WAY_W] = {WAY_W{1'b0}};
  assign ig_op_rec_d1[OPF_DSTATE_LSB+:HST_W] = HST_I;
  assign ig_op_rec_d1[OPF_DSHARERS_LSB+:NUM_HARTS] = {NUM_HARTS{1'b0}};

  apl_fifo #(
      .WIDTH(OP_W),
      .DEPTH(OUT_DEPTH)
  ) u_req_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(ig_take_o || ig_evt_take_o),
      .in_ready_o(ig_out_space),
      .in_data_i(ig_op_rec_d1),
      .out_valid_o(ig_req_valid_o),
      .out_ready_i(tp_req_ready_i),
      .out_data_o(ig_req_o),
      .count_o(ig_req_out_count)
  );

  // Build the own response
  assign ig_own_rec_d1[RSPOF_OP_LSB+:RSPO_OP_W] = ig_own_retry_d1 ? RSPO_RETRY_ACK : RSPO_COMP;
  assign ig_own_rec_d1[RSPOF_HART_LSB+:HART_W] = ig_hart_d1;
  assign ig_own_rec_d1[RSPOF_TXN_LSB+:TXN_W] = ig_txn_d1;
  assign ig_own_rec_d1[RSPOF_TRK_LSB+:TRK_W] = {TRK_W{1'b0}};
  assign ig_own_rec_d1[RSPOF_GRANT_LSB+:GRANT_W] = GRANT_NONE;
  assign ig_own_rec_d1[RSPOF_ERR_LSB] = ig_own_err_d1;

  apl_fifo #(
      .WIDTH(RSPO_FLIT_W),
      .DEPTH(OUT_DEPTH)
  ) u_own_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(ig_own_push),
      .in_ready_o(ig_own_space),
      .in_data_i(ig_own_rec_d1),
      .out_valid_o(ig_own_valid_o),
      .out_ready_i(ig_own_ready_i),
      .out_data_o(ig_own_flit_o),
      .count_o(ig_own_out_count)
  );

endmodule
