// Atomic unit checker

module apl_amo_chk #(
    parameter int ECC_EN = 1
) (
    clk,
    rst_n,
    ig_amo_attr_valid_i,
    ig_amo_attr_trk_i,
    ig_amo_attr_i,
    dt_amo_opnd_valid_i,
    dt_amo_opnd_trk_i,
    dt_amo_valid_s1_i,
    dt_amo_err_s1_i,
    dt_amo_trk_s1_i,
    am_valid_s3_o,
    am_push_s3_o,
    am_fail_s3_o,
    am_err_s3_q,
    am_old_s3_o,
    am_valid_s5_o,
    am_fail_s5_o,
    am_row_s5_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam int ROW_W = DATA_W + ((ECC_EN != 0) ? DATA_ECC_W : 0);

  input logic clk;
  input logic rst_n;
  input logic ig_amo_attr_valid_i;
  input logic [TRK_W-1:0] ig_amo_attr_trk_i;
  input logic [AMO_ATTR_W-1:0] ig_amo_attr_i;
  input logic dt_amo_opnd_valid_i;
  input logic [TRK_W-1:0] dt_amo_opnd_trk_i;
  input logic dt_amo_valid_s1_i;
  input logic dt_amo_err_s1_i;
  input logic [TRK_W-1:0] dt_amo_trk_s1_i;
  input logic am_valid_s3_o;
  input logic am_push_s3_o;
  input logic am_fail_s3_o;
  input logic am_err_s3_q;
  input logic [AMO_DATA_W-1:0] am_old_s3_o;
  input logic am_valid_s5_o;
  input logic am_fail_s5_o;
  input logic [ROW_W-1:0] am_row_s5_o;

  logic [AMO_OP_W-1:0] attr_op;
  logic [AMO_SIZE_W-1:0] attr_size;
  logic [LINE_OFFSET_W-1:0] attr_offset;

  assign attr_op = ig_amo_attr_i[AMF_OP_LSB+:AMO_OP_W];
  assign attr_size = ig_amo_attr_i[AMF_SIZE_LSB+:AMO_SIZE_W];
  assign attr_offset = ig_amo_attr_i[AMF_OFFSET_LSB+:LINE_OFFSET_W];

  // Decode stores only request trackers' legal atomics
  a_attr_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_amo_attr_valid_i |-> int'(ig_amo_attr_trk_i) < NUM_TRK && attr_op <= AMO_MAXU &&
      (attr_size == AMO_SIZE_4 || attr_size == AMO_SIZE_8) &&
      (attr_size == AMO_SIZE_8 ? attr_offset[2:0] == '0 : attr_offset[1:0] == '0));

  a_operand_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_amo_opnd_valid_i |-> int'(dt_amo_opnd_trk_i) < NUM_TRK);

  // A job reads an entry that holds both its attributes and its operand
  logic [NUM_TRK-1:0] attr_written;
  logic [NUM_TRK-1:0] operand_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attr_written <= '0;
      operand_written <= '0;
    end else begin
      if (ig_amo_attr_valid_i && int'(ig_amo_attr_trk_i) < NUM_TRK) begin
        attr_written[ig_amo_attr_trk_i] <= 1'b1;
      end
      if (dt_amo_opnd_valid_i && int'(dt_amo_opnd_trk_i) < NUM_TRK) begin
        operand_written[dt_amo_opnd_trk_i] <= 1'b1;
      end
    end
  end

  a_job_entry_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_amo_valid_s1_i && !dt_amo_err_s1_i |-> int'(dt_amo_trk_s1_i) < NUM_TRK &&
      attr_written[dt_amo_trk_s1_i] && operand_written[dt_amo_trk_s1_i])
  else $error("atomic job of tracker %0d reads an entry that was never filled", dt_amo_trk_s1_i);

  // Every job comes out after a fixed delay, with known values
  a_old_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dt_amo_valid_s1_i |-> ##2 am_valid_s3_o);

  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dt_amo_valid_s1_i |-> ##4 am_valid_s5_o);

  a_old_known :
  assert property (@(posedge clk) disable iff (!rst_n) am_valid_s3_o |-> !$isunknown(
      am_fail_s3_o
  ) && (am_fail_s3_o || !$isunknown(
      am_old_s3_o
  )));

  a_row_known :
  assert property (@(posedge clk) disable iff (!rst_n) am_valid_s5_o |-> !$isunknown(
      am_fail_s5_o
  ) && (am_fail_s5_o || !$isunknown(
      am_row_s5_o
  )));

  // The push copy of the stage valid never differs from it
  a_push_copy :
  assert property (@(posedge clk) disable iff (!rst_n) am_push_s3_o == am_valid_s3_o);

  // Without check bits only a job that came with an error fails
  if (ECC_EN == 0) begin : g_plain
    a_no_double :
    assert property (@(posedge clk) disable iff (!rst_n) am_valid_s3_o && am_fail_s3_o |-> am_err_s3_q);
  end

endmodule
