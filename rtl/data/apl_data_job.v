// Data array atomic job

module apl_data_job #(
    parameter integer SETS   = 2048,
    parameter integer ECC_EN = 1
) (
    clk,
    rst_n,
    ig_amo_attr_valid_i,
    ig_amo_attr_trk_i,
    ig_amo_attr_i,
    dt_amo_exp_set_i,
    dt_amo_exp_trk_i,
    dt_amo_exp_clear_i,
    dt_amo_look_id_i,
    dt_amo_look_valid_o,
    dt_amo_exp_o,
    dt_amo_opnd_valid_i,
    dt_amo_opnd_trk_i,
    dt_amo_opnd_i,
    dt_amo_look_trk_i,
    am_look_beat_o,
    dt_amo_issue_i,
    dt_amo_valid_s1_i,
    dt_amo_job_s1_i,
    dt_amo_beat_s1_i,
    dt_amo_bank_s1_i,
    dt_amo_row_s1_i,
    dt_amo_row_data_s2_i,
    dt_amo_push_o,
    dt_amo_flit_s3_o,
    dt_amo_valid_s5_o,
    dt_amo_fail_s5_o,
    dt_amo_bank_s5_o,
    dt_amo_row_s5_o,
    dt_amo_row_data_s5_o,
    dt_amo_done_ok_o,
    dt_amo_done_valid_o,
    dt_amo_done_ready_i,
    dt_amo_done_o,
    dt_amo_done_space_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;
  localparam integer CHECK_BITS = (ECC_EN != 0) ? DATA_ECC_W : 0;
  localparam integer ROW_W = DATA_W + CHECK_BITS;

  // Completion queue, and jobs between the read issue and the queue, at most five
  localparam integer DONE_DEPTH = 8;
  localparam integer DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam [DONE_COUNT_W:0] DONE_LIMIT = DONE_DEPTH[DONE_COUNT_W:0];
  localparam integer PEND_W = 3;

  // Job context carried by the atomic unit
  localparam integer CTX_HART_LSB = 0;
  localparam integer CTX_TXN_LSB = CTX_HART_LSB + HART_W;
  localparam integer CTX_TRK_LSB = CTX_TXN_LSB + TXN_W;
  localparam integer CTX_BEAT_LSB = CTX_TRK_LSB + TRK_W;
  localparam integer CTX_BANK_LSB = CTX_BEAT_LSB + BEAT_W;
  localparam integer CTX_ROW_LSB = CTX_BANK_LSB + BANK_W;
  localparam integer CTX_W = CTX_ROW_LSB + ROW_ADDR_W;

  input wire clk;
  input wire rst_n;

  // Attributes from decode
  input wire ig_amo_attr_valid_i;
  input wire [TRK_W-1:0] ig_amo_attr_trk_i;
  input wire [AMO_ATTR_W-1:0] ig_amo_attr_i;

  // Operand expectations, set by a job and cleared by tracker as the operand is taken
  input wire dt_amo_exp_set_i;
  input wire [TRK_W-1:0] dt_amo_exp_trk_i;
  input wire [NUM_TRK-1:0] dt_amo_exp_clear_i;
  input wire [TRK_W-1:0] dt_amo_look_id_i;
  output wire dt_amo_look_valid_o;
  output wire [NUM_TRK-1:0] dt_amo_exp_o;

  // Operand from the inbound queue
  input wire dt_amo_opnd_valid_i;
  input wire [TRK_W-1:0] dt_amo_opnd_trk_i;
  input wire [AMO_DATA_W-1:0] dt_amo_opnd_i;

  // Beat of a tracker's atomic, for the read slots
  input wire [TRK_W-1:0] dt_amo_look_trk_i;
  output wire am_look_beat_o;

  // Job at the bank read, and its beat a cycle later
  input wire dt_amo_issue_i;
  input wire dt_amo_valid_s1_i;
  input wire [DJOB_W-1:0] dt_amo_job_s1_i;
  input wire dt_amo_beat_s1_i;
  input wire [BANK_W-1:0] dt_amo_bank_s1_i;
  input wire [ROW_ADDR_W-1:0] dt_amo_row_s1_i;
  input wire [ROW_W-1:0] dt_amo_row_data_s2_i;

  // AtomicData, and the write of the new beat
  output wire dt_amo_push_o;
  output wire [DATO_FLIT_W-1:0] dt_amo_flit_s3_o;
  output wire dt_amo_valid_s5_o;
  output wire dt_amo_fail_s5_o;
  output wire [BANK_W-1:0] dt_amo_bank_s5_o;
  output wire [ROW_ADDR_W-1:0] dt_amo_row_s5_o;
  output wire [ROW_W-1:0] dt_amo_row_data_s5_o;

  // Completions
  output wire dt_amo_done_ok_o;
  output wire dt_amo_done_valid_o;
  input wire dt_amo_done_ready_i;
  output wire [DDONE_W-1:0] dt_amo_done_o;
  output wire dt_amo_done_space_o;

  reg [NUM_TRK-1:0] dt_amo_exp_q;
  wire [(1<<TRK_W)-1:0] dt_amo_exp_pad;
  wire [NUM_TRK-1:0] dt_amo_exp_set_oh;
  wire [CTX_W-1:0] dt_amo_ctx_s1;
  wire am_valid_s3;
  wire am_push_s3;
  wire am_fail_s3;
  wire [AMO_DATA_W-1:0] am_old_s3;
  wire [CTX_W-1:0] am_ctx_s3;
  wire am_valid_s5;
  wire am_fail_s5;
  wire [CTX_W-1:0] am_ctx_s5;
  reg [PEND_W-1:0] dt_amo_pend_q;
  wire [DONE_COUNT_W-1:0] dt_amo_done_count;
  wire [DONE_COUNT_W:0] dt_amo_done_resv;
  wire [DDONE_W-1:0] dt_amo_done_s5;

  // Expect one operand per tracker
  assign dt_amo_exp_set_oh = trk_one_hot(dt_amo_exp_set_i, dt_amo_exp_trk_i);
  assign dt_amo_exp_pad = {{((1 << TRK_W) - NUM_TRK) {1'b0}}, dt_amo_exp_q};
  assign dt_amo_look_valid_o = dt_amo_exp_pad[dt_amo_look_id_i];
  assign dt_amo_exp_o = dt_amo_exp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_amo_exp_q <= {NUM_TRK{1'b0}};
    end else begin
      dt_amo_exp_q <= (dt_amo_exp_q & ~dt_amo_exp_clear_i) | dt_amo_exp_set_oh;
    end
  end

  // Run the job in the atomic unit, which carries its context to the old value and the write
  assign dt_amo_ctx_s1[CTX_HART_LSB+:HART_W] = dt_amo_job_s1_i[DJF_HART_LSB+:HART_W];
  assign dt_amo_ctx_s1[CTX_TXN_LSB+:TXN_W] = dt_amo_job_s1_i[DJF_TXN_LSB+:TXN_W];
  assign dt_amo_ctx_s1[CTX_TRK_LSB+:TRK_W] = dt_amo_job_s1_i[DJF_TRK_LSB+:TRK_W];
  assign dt_amo_ctx_s1[CTX_BEAT_LSB+:BEAT_W] = dt_amo_beat_s1_i;
  assign dt_amo_ctx_s1[CTX_BANK_LSB+:BANK_W] = dt_amo_bank_s1_i;
  assign dt_amo_ctx_s1[CTX_ROW_LSB+:ROW_ADDR_W] = dt_amo_row_s1_i;

  apl_amo #(
      .ECC_EN(ECC_EN),
      .CTX_W (CTX_W)
  ) u_amo (
      .clk                (clk),
      .rst_n              (rst_n),
      .ig_amo_attr_valid_i(ig_amo_attr_valid_i),
      .ig_amo_attr_trk_i  (ig_amo_attr_trk_i),
      .ig_amo_attr_i      (ig_amo_attr_i),
      .dt_amo_opnd_valid_i(dt_amo_opnd_valid_i),
      .dt_amo_opnd_trk_i  (dt_amo_opnd_trk_i),
      .dt_amo_opnd_i      (dt_amo_opnd_i),
      .dt_amo_look_trk_i  (dt_amo_look_trk_i),
      .am_look_beat_o     (am_look_beat_o),
      .dt_amo_valid_s1_i  (dt_amo_valid_s1_i),
      .dt_amo_err_s1_i    (dt_amo_job_s1_i[DJF_ERR_LSB]),
      .dt_amo_trk_s1_i    (dt_amo_job_s1_i[DJF_TRK_LSB+:TRK_W]),
      .dt_amo_ctx_s1_i    (dt_amo_ctx_s1),
      .dt_amo_row_s2_i    (dt_amo_row_data_s2_i),
      .am_valid_s3_o      (am_valid_s3),
      .am_push_s3_o       (am_push_s3),
      .am_fail_s3_o       (am_fail_s3),
      .am_old_s3_o        (am_old_s3),
      .am_ctx_s3_o        (am_ctx_s3),
      .am_valid_s5_o      (am_valid_s5),
      .am_fail_s5_o       (am_fail_s5),
      .am_row_s5_o        (dt_amo_row_data_s5_o),
      .am_ctx_s5_o        (am_ctx_s5)
  );

  // Send the old value as AtomicData, zero with the error flag when the job came with an error
  // or the beat was uncorrectable
  assign dt_amo_push_o = am_push_s3;
  assign dt_amo_flit_s3_o[DATOF_OP_LSB+:DATO_OP_W] = DATO_ATOMIC_DATA;
  assign dt_amo_flit_s3_o[DATOF_HART_LSB+:HART_W] = am_ctx_s3[CTX_HART_LSB+:HART_W];
  assign dt_amo_flit_s3_o[DATOF_TXN_LSB+:TXN_W] = am_ctx_s3[CTX_TXN_LSB+:TXN_W];
  assign dt_amo_flit_s3_o[DATOF_TRK_LSB+:TRK_W] = am_ctx_s3[CTX_TRK_LSB+:TRK_W];
  assign dt_amo_flit_s3_o[DATOF_BEAT_LSB+:BEAT_W] = am_ctx_s3[CTX_BEAT_LSB+:BEAT_W];
  assign dt_amo_flit_s3_o[DATOF_GRANT_LSB+:GRANT_W] = GRANT_NONE;
  assign dt_amo_flit_s3_o[DATOF_ERR_LSB] = am_fail_s3;
  assign dt_amo_flit_s3_o[DATOF_DATA_LSB+:DATA_W] = {
    {(DATA_W - AMO_DATA_W) {1'b0}}, am_fail_s3 ? {AMO_DATA_W{1'b0}} : am_old_s3
  };

  // Write the new beat in the slot reserved with the read, and complete after it. An injected
  // error waits for the next fill or inbound write, which keeps the injection off the slot.
  assign dt_amo_valid_s5_o = am_valid_s5;
  assign dt_amo_fail_s5_o = am_fail_s5;
  assign dt_amo_bank_s5_o = am_ctx_s5[CTX_BANK_LSB+:BANK_W];
  assign dt_amo_row_s5_o = am_ctx_s5[CTX_ROW_LSB+:ROW_ADDR_W];
  assign dt_amo_done_s5[DDF_KIND_LSB+:DJK_W] = DJK_AMO;
  assign dt_amo_done_s5[DDF_TRK_LSB+:TRK_W] = am_ctx_s5[CTX_TRK_LSB+:TRK_W];
  assign dt_amo_done_s5[DDF_ERR_LSB] = am_fail_s5;

  // Count the jobs from their read issue to the completion queue in a register of their own,
  // apart from the stage valids of the atomic unit, and reserve queue space with the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_amo_pend_q <= {PEND_W{1'b0}};
    end else begin
      dt_amo_pend_q <= dt_amo_pend_q + {{(PEND_W - 1) {1'b0}}, dt_amo_issue_i} -
          {{(PEND_W - 1) {1'b0}}, am_valid_s5};
    end
  end

  assign dt_amo_done_resv = {1'b0, dt_amo_done_count} +
      {{(DONE_COUNT_W + 1 - PEND_W) {1'b0}}, dt_amo_pend_q};
  assign dt_amo_done_ok_o = (dt_amo_done_resv < DONE_LIMIT);

  apl_fifo #(
      .WIDTH(DDONE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (am_valid_s5),
      .in_ready_o (dt_amo_done_space_o),
      .in_data_i  (dt_amo_done_s5),
      .out_valid_o(dt_amo_done_valid_o),
      .out_ready_i(dt_amo_done_ready_i),
      .out_data_o (dt_amo_done_o),
      .count_o    (dt_amo_done_count)
  );

  // The old value goes out with the push copy of the stage valid, the context is carried whole
  // and each end takes its own fields
  wire dt_amo_job_unused;

  assign dt_amo_job_unused = ^{am_valid_s3, dt_amo_job_s1_i, am_ctx_s3, am_ctx_s5};

endmodule
