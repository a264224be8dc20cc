// Maintenance walk checker

module apl_maint_chk (
    clk,
    rst_n,
    mt_op_valid_o,
    tp_mt_op_ready_i,
    mt_op_o,
    mt_init_done_o,
    mt_flush_start_i,
    mt_flush_busy_o,
    mt_flush_done_o,
    tp_walk_valid_i,
    mt_rsv_req_o,
    mt_rsv_part_o,
    trk_mt_take_i,
    trk_free_id_i,
    trk_mt_done_i,
    flush,
    out_count,
    left,
    way,
    parts
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // A walk that moves no step for this long is hung
  localparam int PROGRESS_LIMIT = 10000;
  localparam int WALK_TRK = 8;

  input logic clk;
  input logic rst_n;
  input logic mt_op_valid_o;
  input logic tp_mt_op_ready_i;
  input logic [OP_W-1:0] mt_op_o;
  input logic mt_init_done_o;
  input logic mt_flush_start_i;
  input logic mt_flush_busy_o;
  input logic mt_flush_done_o;
  input logic tp_walk_valid_i;
  input logic mt_rsv_req_o;
  input logic [PART_W-1:0] mt_rsv_part_o;
  input logic trk_mt_take_i;
  input logic [TRK_W-1:0] trk_free_id_i;
  input logic trk_mt_done_i;
  input logic flush;
  input logic [3:0] out_count;
  input logic [NUM_WAYS-1:0] left;
  input logic [WAY_W-1:0] way;
  input logic [NUM_WAYS*PART_W-1:0] parts;

  logic [OPK_W-1:0] kind;
  logic visit_sent;
  logic line_sent;
  logic walk_op;
  logic rsv_valid;
  logic [TRK_W-1:0] rsv_trk;
  logic pending;
  logic progress;
  int unsigned idle_cycles;

  assign kind = mt_op_o[OPF_KIND_LSB+:OPK_W];
  assign walk_op = mt_op_valid_o && (kind != OPK_INIT);
  assign visit_sent = mt_op_valid_o && tp_mt_op_ready_i && (kind == OPK_WALK);
  assign line_sent = mt_op_valid_o && tp_mt_op_ready_i && (kind == OPK_NEW);

  // Track the tracker taken for the next line, and the start waiting for its done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid <= 1'b0;
      rsv_trk   <= '0;
      pending   <= 1'b0;
    end else begin
      if (trk_mt_take_i) begin
        rsv_valid <= 1'b1;
        rsv_trk   <= trk_free_id_i;
      end else if (line_sent) begin
        rsv_valid <= 1'b0;
      end
      if (mt_flush_start_i && !mt_flush_busy_o) begin
        pending <= 1'b1;
      end else if (mt_flush_done_o) begin
        pending <= 1'b0;
      end
    end
  end

  // Count cycles of a busy walk without a step
  assign progress = visit_sent || line_sent || tp_walk_valid_i || trk_mt_take_i || trk_mt_done_i ||
      mt_flush_done_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= 0;
    end else if (!mt_flush_busy_o || progress) begin
      idle_cycles <= 0;
    end else if (idle_cycles < PROGRESS_LIMIT) begin
      idle_cycles <= idle_cycles + 1;
    end
  end

  // Trackers
  a_take_asked :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mt_take_i |-> mt_rsv_req_o)
  else $error("walk tracker taken without a request");

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mt_take_i |-> !rsv_valid)
  else $error("walk took a second tracker before sending its line");

  a_line_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid_o && (kind == OPK_NEW) |-> rsv_valid && (mt_op_o[OPF_TRK_LSB+:TRK_W] == rsv_trk))
  else $error("walk operation without a reserved tracker");

  a_line_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid_o && (kind == OPK_NEW) |-> mt_op_o[OPF_APART_LSB+:PART_W] == mt_rsv_part_o)
  else $error("walk operation counted against another partition than its tracker");

  a_line_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid_o && (kind == OPK_NEW) |->
      mt_op_o[OPF_OP_LSB+:REQ_OP_W] == (flush ? REQ_CLEAN_INVALID : REQ_CLEAN_SHARED))
  else $error("walk operation of the wrong kind");

  // Registered way and request match the lines left
  a_way_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      left != '0 |-> left[way] && ((left & ((NUM_WAYS'(1) << way) - NUM_WAYS'(1))) == '0))
  else $error("walk way is not the lowest line left");

  a_rsv_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_rsv_req_o == (mt_flush_busy_o && mt_init_done_o && (left != '0) && !rsv_valid &&
      (out_count != 4'(WALK_TRK))))
  else $error("walk tracker request does not follow the walk state");

  a_rsv_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_rsv_req_o |-> mt_rsv_part_o == parts[way*PART_W+:PART_W])
  else $error("walk tracker request names another partition than its line");

  a_out_cap :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 4'(WALK_TRK))
  else $error("walk holds too many trackers");

  a_done_out :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mt_done_i |-> out_count != '0)
  else $error("walk completion with no operation in flight");

  // Busy from start to done
  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_flush_start_i && !mt_flush_busy_o |=> mt_flush_busy_o)
  else $error("walk start did not raise busy");

  a_busy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_flush_busy_o |=> mt_flush_busy_o || mt_flush_done_o)
  else $error("busy fell without done");

  a_done_fall :
  assert property (@(posedge clk) disable iff (!rst_n) mt_flush_done_o |-> !mt_flush_busy_o)
  else $error("done while still busy");

  a_walk_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_op |-> mt_flush_busy_o && mt_init_done_o)
  else $error("walk operation outside a walk");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mt_flush_busy_o |-> !mt_rsv_req_o && (out_count == '0))
  else $error("walk trackers outside a walk");

  // Done exactly once per start
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) mt_flush_done_o |-> pending)
  else $error("done without a start");

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_flush_start_i && !mt_flush_busy_o |-> !pending || mt_flush_done_o)
  else $error("second start accepted before done");

  // Progress bound
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle_cycles < PROGRESS_LIMIT)
  else $error("walk made no progress for %0d cycles", PROGRESS_LIMIT);

  // Cases the tests must reach
  c_line_sent :
  cover property (@(posedge clk) disable iff (!rst_n) line_sent);
  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) mt_flush_done_o);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_count == 4'(WALK_TRK));

endmodule
