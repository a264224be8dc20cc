// Tracker line CAM

module apl_trk_cam #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048
) (
    clk,
    rst_n,
    tp_cam_valid_s1_i,
    tp_cam_line_s1_i,
    tp_cam_trk_s1_i,
    tp_cam_replay_s1_i,
    trk_cam_hit_s2_o,
    trk_cam_tail_s2_o,
    trk_cam_busy_s2_o,
    tp_start_valid_i,
    tp_start_i,
    trk_done_direct_i,
    trk_start_first_o,
    trk_take_load_i,
    trk_take_line_i,
    trk_drel_valid_i,
    trk_drel_id_i,
    trk_rel_valid_i,
    trk_rel_id_i,
    trk_rel_set_i,
    trk_vrel_next_valid_i,
    trk_vrel_next_id_i,
    trk_vrel_valid_i,
    trk_vrel_id_i,
    mem_wbb_freed_i,
    trk_line_o,
    trk_wake_line_o,
    trk_wake_set_o,
    trk_wake_wbb_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);

  input wire clk;
  input wire rst_n;

  // Lookup at S1, answer at S2
  input wire tp_cam_valid_s1_i;
  input wire [LINE_W-1:0] tp_cam_line_s1_i;
  input wire [TRK_W-1:0] tp_cam_trk_s1_i;
  input wire tp_cam_replay_s1_i;
  output reg trk_cam_hit_s2_o;
  output reg [TRK_W-1:0] trk_cam_tail_s2_o;
  output reg [NUM_WAYS-1:0] trk_cam_busy_s2_o;

  // Starts, line releases and freed writeback entries
  input wire tp_start_valid_i;
  input wire [START_W-1:0] tp_start_i;
  input wire trk_done_direct_i;
  output wire trk_start_first_o;

  // Line of a request tracker taken in the previous cycle
  input wire [NUM_TRK-1:0] trk_take_load_i;
  input wire [LINE_W-1:0] trk_take_line_i;

  input wire trk_drel_valid_i;
  input wire [TRK_W-1:0] trk_drel_id_i;
  input wire trk_rel_valid_i;
  input wire [TRK_W-1:0] trk_rel_id_i;
  input wire [SET_W-1:0] trk_rel_set_i;
  input wire trk_vrel_next_valid_i;
  input wire [TRK_W-1:0] trk_vrel_next_id_i;
  input wire trk_vrel_valid_i;
  input wire [TRK_W-1:0] trk_vrel_id_i;
  input wire mem_wbb_freed_i;

  // Request lines, and wait reasons gone since each tracker's last lookup
  output wire [NUM_TRK_ALL*LINE_W-1:0] trk_line_o;
  output wire [NUM_TRK_ALL-1:0] trk_wake_line_o;
  output wire [NUM_TRK_ALL-1:0] trk_wake_set_o;
  output wire [NUM_TRK_ALL-1:0] trk_wake_wbb_o;

  // Entries. Only request trackers hold victims.
  reg [NUM_TRK_ALL-1:0] cm_req_valid_q;
  reg [NUM_TRK_ALL*LINE_W-1:0] cm_req_line_q;
  reg [NUM_TRK-1:0] cm_vic_valid_q;
  reg [NUM_TRK*LINE_W-1:0] cm_vic_line_q;
  reg [NUM_TRK_ALL-1:0] cm_way_valid_q;
  reg [NUM_TRK_ALL*WAY_W-1:0] cm_way_q;
  reg [NUM_TRK_ALL-1:0] cm_tail_q;

  // Lookup records and the reasons gone since
  reg [NUM_TRK_ALL*TRK_W-1:0] cm_holder_q;
  reg [NUM_TRK_ALL-1:0] cm_holder_vic_q;
  reg [NUM_TRK_ALL*SET_W-1:0] cm_set_q;
  reg [NUM_TRK_ALL-1:0] cm_gone_line_q;
  reg [NUM_TRK_ALL-1:0] cm_gone_set_q;
  reg [NUM_TRK_ALL-1:0] cm_gone_wbb_q;

  // Answer details kept with the S2 outputs
  reg cm_valid_s2_q;
  reg [TRK_W-1:0] cm_trk_s2_q;
  reg cm_tail_vic_s2_q;
  reg [SET_W-1:0] cm_set_s2_q;

  // Set of the victim release in this cycle, selected a cycle ahead
  reg cm_vrel_set_valid_q;
  reg [SET_W-1:0] cm_vrel_set_q;

  // Release events of the previous cycle
  reg cm_rel_d_q;
  reg [TRK_W-1:0] cm_rel_id_d_q;
  reg cm_rel_set_valid_d_q;
  reg [SET_W-1:0] cm_rel_set_d_q;
  reg cm_vrel_d_q;
  reg [TRK_W-1:0] cm_vrel_id_d_q;
  reg cm_vrel_set_valid_d_q;
  reg [SET_W-1:0] cm_vrel_set_d_q;
  reg cm_freed_d_q;
  reg cm_drel_d_q;
  reg [TRK_W-1:0] cm_drel_id_d_q;

  wire [SET_W-1:0] cm_look_set;
  wire [NUM_TRK_ALL-1:0] cm_self;
  wire [NUM_TRK_ALL-1:0] cm_match_req;
  wire [NUM_TRK-1:0] cm_match_vic;
  wire [NUM_TRK_ALL-1:0] cm_match_tail;
  wire cm_tail_any;
  wire cm_vic_any;
  wire cm_hit_d;
  wire [TRK_W-1:0] cm_tail_d;
  wire [NUM_TRK_ALL*NUM_WAYS-1:0] cm_way_busy;
  reg [NUM_WAYS-1:0] cm_busy_d;

  wire [TRK_W-1:0] cm_start_trk;
  wire [STM_W-1:0] cm_start_mode;
  wire cm_start_active;
  wire cm_start_wait;
  wire cm_start_done;
  wire cm_start_first;
  wire cm_start_vic;
  wire cm_start_holder_vic;
  wire [NUM_TRK_ALL-1:0] cm_start_sel;
  wire [NUM_TRK_ALL-1:0] cm_start_oh;
  wire [NUM_TRK_ALL-1:0] cm_untail_oh;
  wire [NUM_TRK_ALL-1:0] cm_rel_oh;
  wire [NUM_TRK_ALL-1:0] cm_drel_oh;
  wire [NUM_TRK-1:0] cm_vrel_oh;
  wire [NUM_TRK_ALL-1:0] cm_look_oh;
  wire [NUM_TRK-1:0] cm_vrel_next_oh;
  reg cm_vrel_next_set_valid;
  reg [SET_W-1:0] cm_vrel_next_set;

  wire cm_rel_set_valid;
  wire [SET_W-1:0] cm_rel_set;
  wire cm_vrel_set_valid;
  wire [SET_W-1:0] cm_vrel_set;
  wire cm_init_line;
  wire cm_init_set;
  wire cm_init_wbb;
  wire [NUM_TRK_ALL-1:0] cm_take_oh;

  genvar trk;

  // Index of a one-hot tracker vector
  function automatic [TRK_W-1:0] index_of;
    input [NUM_TRK_ALL-1:0] one_hot;
    integer position;
    begin
      index_of = {TRK_W{1'b0}};
      for (position = 0; position < NUM_TRK_ALL; position = position + 1) begin
        index_of = index_of | ({TRK_W{one_hot[position]}} & position[TRK_W-1:0]);
      end
    end
  endfunction

  // Only the set bits of a line are used
  function automatic [SET_W-1:0] set_of;
    input [LINE_W-1:0] line;
    begin
      set_of = line[SLICE_W+:SET_W];
    end
  endfunction

  // Compare every request and victim line with the lookup
  assign cm_look_set = set_of(tp_cam_line_s1_i);
  assign cm_self = trk_all_one_hot(1'b1, tp_cam_trk_s1_i);

  generate
    for (trk = 0; trk < NUM_TRK_ALL; trk = trk + 1) begin : g_look
      wire [SET_W-1:0] entry_set;

      assign entry_set = set_of(cm_req_line_q[trk*LINE_W+:LINE_W]);
      assign cm_match_req[trk] = cm_req_valid_q[trk] && !cm_self[trk] &&
          !tp_cam_replay_s1_i && (cm_req_line_q[trk*LINE_W+:LINE_W] == tp_cam_line_s1_i);
      if (trk < NUM_TRK) begin : g_vic
        assign cm_match_vic[trk] = cm_vic_valid_q[trk] && !cm_self[trk] &&
            (cm_vic_line_q[trk*LINE_W+:LINE_W] == tp_cam_line_s1_i);
      end
      assign cm_way_busy[trk*NUM_WAYS+:NUM_WAYS] =
          (cm_way_valid_q[trk] && !cm_self[trk] && (entry_set == cm_look_set)) ?
          ({{(NUM_WAYS - 1) {1'b0}}, 1'b1} << cm_way_q[trk*WAY_W+:WAY_W]) : {NUM_WAYS{1'b0}};
    end
  endgenerate

  // A replay is the oldest request on its line, so only a victim hold can be ahead of it. A new
  // request queues behind the youngest request on the line, else behind the victim hold.
  assign cm_match_tail = cm_match_req & cm_tail_q;
  assign cm_tail_any = |cm_match_tail;
  assign cm_vic_any = |cm_match_vic;
  assign cm_hit_d = (|cm_match_req) || cm_vic_any;

  // Encode both choices and select late. A line has at most one tail request and one victim
  // hold, so an OR of the indexes is enough and no priority chain is built.
  assign cm_tail_d = cm_tail_any ? index_of(cm_match_tail) :
      index_of({{NUM_EVT{1'b0}}, cm_match_vic});

  integer way_trk;
  always @* begin
    cm_busy_d = {NUM_WAYS{1'b0}};
    for (way_trk = 0; way_trk < NUM_TRK_ALL; way_trk = way_trk + 1) begin
      cm_busy_d = cm_busy_d | cm_way_busy[way_trk*NUM_WAYS+:NUM_WAYS];
    end
  end

  // Register the answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_cam_hit_s2_o <= 1'b0;
      trk_cam_tail_s2_o <= {TRK_W{1'b0}};
      trk_cam_busy_s2_o <= {NUM_WAYS{1'b0}};
      cm_valid_s2_q <= 1'b0;
      cm_trk_s2_q <= {TRK_W{1'b0}};
      cm_tail_vic_s2_q <= 1'b0;
      cm_set_s2_q <= {SET_W{1'b0}};
    end else begin
      trk_cam_hit_s2_o <= cm_hit_d;
      trk_cam_tail_s2_o <= cm_tail_d;
      trk_cam_busy_s2_o <= cm_busy_d;
      cm_valid_s2_q <= tp_cam_valid_s1_i;
      cm_trk_s2_q <= tp_cam_trk_s1_i;
      cm_tail_vic_s2_q <= cm_vic_any && !cm_tail_any;
      cm_set_s2_q <= cm_look_set;
    end
  end

  // Decode the start
  assign cm_start_trk = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign cm_start_mode = tp_start_i[STF_MODE_LSB+:STM_W];
  assign cm_start_active = tp_start_valid_i && (cm_start_mode == STM_ACTIVE);
  assign cm_start_wait = tp_start_valid_i && ((cm_start_mode == STM_WAIT_LINE) ||
      (cm_start_mode == STM_WAIT_SET) || (cm_start_mode == STM_WAIT_WBB));
  assign cm_start_done = tp_start_valid_i && (cm_start_mode == STM_DONE);
  assign cm_start_sel = trk_all_one_hot(1'b1, cm_start_trk);
  assign cm_start_first = ~|(cm_req_valid_q & cm_start_sel);
  assign cm_start_holder_vic = |(cm_holder_vic_q & cm_start_sel);
  assign trk_start_first_o = cm_start_first;

  // A request completed at S4 whose tracker goes free at once is not written. A replayed one
  // leaves with its release in the next cycle.
  assign cm_start_oh = trk_all_one_hot(
      cm_start_active || cm_start_wait || (cm_start_done && !trk_done_direct_i), cm_start_trk
  );
  assign cm_start_vic = tp_start_i[STF_VIC_VALID_LSB] &&
      (tp_start_i[STF_VIC_STATE_LSB+:HST_W] != HST_I);

  // A new request queued behind a request takes over the tail
  assign cm_untail_oh = trk_all_one_hot(
      tp_start_valid_i && (cm_start_mode == STM_WAIT_LINE) && cm_start_first && !cm_start_holder_vic,
      tp_start_i[STF_HOLDER_LSB+:TRK_W]
  );

  assign cm_rel_oh = trk_all_one_hot(trk_rel_valid_i, trk_rel_id_i);
  assign cm_drel_oh = trk_all_one_hot(trk_drel_valid_i, trk_drel_id_i);
  assign cm_take_oh = {{NUM_EVT{1'b0}}, trk_take_load_i};
  assign cm_vrel_oh = trk_one_hot(trk_vrel_valid_i, trk_vrel_id_i);

  // Update the entries
  generate
    for (trk = 0; trk < NUM_TRK_ALL; trk = trk + 1) begin : g_entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cm_req_valid_q[trk] <= 1'b0;
          cm_way_valid_q[trk] <= 1'b0;
          cm_tail_q[trk] <= 1'b0;
        end else begin
          if (cm_rel_oh[trk] || cm_drel_oh[trk]) begin
            cm_req_valid_q[trk] <= 1'b0;
            cm_way_valid_q[trk] <= 1'b0;
            cm_tail_q[trk] <= 1'b0;
          end else if (cm_start_oh[trk]) begin
            cm_req_valid_q[trk] <= 1'b1;
            // A request completed at S4 still holds its line and way until its Comp is out
            cm_way_valid_q[trk] <= (cm_start_active || cm_start_done) &&
                (tp_start_i[STF_HIT_LSB] || tp_start_i[STF_ALLOC_LSB]);
            if (cm_start_first) begin
              cm_tail_q[trk] <= 1'b1;
            end
          end else if (cm_untail_oh[trk]) begin
            cm_tail_q[trk] <= 1'b0;
          end
        end
      end

      // Write the line after the take as well, so failed writes of it are matched before the
      // start. The entry is not valid until its start, so no compare sees the early line.
      always @(posedge clk) begin
        if (cm_start_oh[trk]) begin
          cm_req_line_q[trk*LINE_W+:LINE_W] <= tp_start_i[STF_LINE_LSB+:LINE_W];
          cm_way_q[trk*WAY_W+:WAY_W] <= tp_start_i[STF_WAY_LSB+:WAY_W];
        end else if (cm_take_oh[trk]) begin
          cm_req_line_q[trk*LINE_W+:LINE_W] <= trk_take_line_i;
        end
      end

      // Keep the victim line of a request tracker
      if (trk < NUM_TRK) begin : g_vic
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cm_vic_valid_q[trk] <= 1'b0;
          end else if (cm_rel_oh[trk] || cm_vrel_oh[trk]) begin
            cm_vic_valid_q[trk] <= 1'b0;
          end else if (cm_start_oh[trk]) begin
            cm_vic_valid_q[trk] <= cm_start_active && cm_start_vic;
          end
        end

        always @(posedge clk) begin
          if (cm_start_oh[trk]) begin
            cm_vic_line_q[trk*LINE_W+:LINE_W] <= tp_start_i[STF_VIC_LINE_LSB+:LINE_W];
          end
        end
      end
    end
  endgenerate

  assign trk_line_o = cm_req_line_q;

  // Select the victim set one cycle before its release is broadcast. The released entry cannot
  // change in between, because its tracker waits for this event before it can finish.
  assign cm_vrel_next_oh = trk_one_hot(trk_vrel_next_valid_i, trk_vrel_next_id_i);

  integer vic_trk;
  always @* begin
    cm_vrel_next_set_valid = 1'b0;
    cm_vrel_next_set = {SET_W{1'b0}};
    for (vic_trk = 0; vic_trk < NUM_TRK; vic_trk = vic_trk + 1) begin
      cm_vrel_next_set_valid = cm_vrel_next_set_valid ||
          (cm_vrel_next_oh[vic_trk] && cm_vic_valid_q[vic_trk]);
      cm_vrel_next_set = cm_vrel_next_set |
          ({SET_W{cm_vrel_next_oh[vic_trk]}} & set_of(cm_vic_line_q[vic_trk*LINE_W+:LINE_W]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_vrel_set_valid_q <= 1'b0;
      cm_vrel_set_q <= {SET_W{1'b0}};
    end else begin
      cm_vrel_set_valid_q <= cm_vrel_next_set_valid;
      cm_vrel_set_q <= cm_vrel_next_set;
    end
  end

  // Sets of this cycle's releases, for set waiters. A releasing tracker always holds its line,
  // and its set comes registered with the release.
  assign cm_rel_set_valid = trk_rel_valid_i;
  assign cm_rel_set = trk_rel_set_i;
  assign cm_vrel_set_valid = cm_vrel_set_valid_q;
  assign cm_vrel_set = cm_vrel_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_rel_d_q <= 1'b0;
      cm_rel_id_d_q <= {TRK_W{1'b0}};
      cm_rel_set_valid_d_q <= 1'b0;
      cm_rel_set_d_q <= {SET_W{1'b0}};
      cm_vrel_d_q <= 1'b0;
      cm_vrel_id_d_q <= {TRK_W{1'b0}};
      cm_vrel_set_valid_d_q <= 1'b0;
      cm_vrel_set_d_q <= {SET_W{1'b0}};
      cm_freed_d_q <= 1'b0;
      cm_drel_d_q <= 1'b0;
      cm_drel_id_d_q <= {TRK_W{1'b0}};
    end else begin
      cm_rel_d_q <= trk_rel_valid_i;
      cm_rel_id_d_q <= trk_rel_id_i;
      cm_rel_set_valid_d_q <= cm_rel_set_valid;
      cm_rel_set_d_q <= cm_rel_set;
      cm_vrel_d_q <= trk_vrel_valid_i;
      cm_vrel_id_d_q <= trk_vrel_id_i;
      cm_vrel_set_valid_d_q <= cm_vrel_set_valid;
      cm_vrel_set_d_q <= cm_vrel_set;
      cm_freed_d_q <= mem_wbb_freed_i;
      cm_drel_d_q <= trk_drel_valid_i;
      cm_drel_id_d_q <= trk_drel_id_i;
    end
  end

  // A lookup in cycle L sees the entries before that cycle's releases, so the releases of L
  // and of the answer cycle L+1 count as gone when the record is written
  assign cm_init_line = trk_cam_hit_s2_o && (cm_tail_vic_s2_q ?
      ((cm_vrel_d_q && (cm_vrel_id_d_q == trk_cam_tail_s2_o)) ||
       (trk_vrel_valid_i && (trk_vrel_id_i == trk_cam_tail_s2_o))) :
      ((cm_rel_d_q && (cm_rel_id_d_q == trk_cam_tail_s2_o)) ||
       (trk_rel_valid_i && (trk_rel_id_i == trk_cam_tail_s2_o)) ||
       (cm_drel_d_q && (cm_drel_id_d_q == trk_cam_tail_s2_o)) ||
       (trk_drel_valid_i && (trk_drel_id_i == trk_cam_tail_s2_o))));
  assign cm_init_set = (cm_rel_set_valid_d_q && (cm_rel_set_d_q == cm_set_s2_q)) ||
      (cm_vrel_set_valid_d_q && (cm_vrel_set_d_q == cm_set_s2_q)) ||
      (cm_rel_set_valid && (cm_rel_set == cm_set_s2_q)) ||
      (cm_vrel_set_valid && (cm_vrel_set == cm_set_s2_q));
  assign cm_init_wbb = cm_freed_d_q || mem_wbb_freed_i;
  assign cm_look_oh = trk_all_one_hot(cm_valid_s2_q, cm_trk_s2_q);

  // Keep each tracker's lookup record and collect the releases since
  generate
    for (trk = 0; trk < NUM_TRK_ALL; trk = trk + 1) begin : g_wake
      wire [TRK_W-1:0] holder;
      wire holder_vic;
      wire [SET_W-1:0] wait_set;
      wire line_now;
      wire set_now;

      assign holder = cm_holder_q[trk*TRK_W+:TRK_W];
      assign holder_vic = cm_holder_vic_q[trk];
      assign wait_set = cm_set_q[trk*SET_W+:SET_W];
      assign line_now = holder_vic ? (trk_vrel_valid_i && (trk_vrel_id_i == holder)) :
          ((trk_rel_valid_i && (trk_rel_id_i == holder)) || (trk_drel_valid_i && (trk_drel_id_i == holder)));
      assign set_now = (cm_rel_set_valid && (cm_rel_set == wait_set)) ||
          (cm_vrel_set_valid && (cm_vrel_set == wait_set));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cm_holder_q[trk*TRK_W+:TRK_W] <= {TRK_W{1'b0}};
          cm_holder_vic_q[trk] <= 1'b0;
          cm_set_q[trk*SET_W+:SET_W] <= {SET_W{1'b0}};
          cm_gone_line_q[trk] <= 1'b0;
          cm_gone_set_q[trk] <= 1'b0;
          cm_gone_wbb_q[trk] <= 1'b0;
        end else if (cm_look_oh[trk]) begin
          cm_holder_q[trk*TRK_W+:TRK_W] <= trk_cam_tail_s2_o;
          cm_holder_vic_q[trk] <= cm_tail_vic_s2_q;
          cm_set_q[trk*SET_W+:SET_W] <= cm_set_s2_q;
          cm_gone_line_q[trk] <= cm_init_line;
          cm_gone_set_q[trk] <= cm_init_set;
          cm_gone_wbb_q[trk] <= cm_init_wbb;
        end else begin
          cm_gone_line_q[trk] <= cm_gone_line_q[trk] || line_now;
          cm_gone_set_q[trk]  <= cm_gone_set_q[trk] || set_now;
          cm_gone_wbb_q[trk]  <= cm_gone_wbb_q[trk] || mem_wbb_freed_i;
        end
      end

      assign trk_wake_line_o[trk] = cm_gone_line_q[trk] || line_now;
      assign trk_wake_set_o[trk]  = cm_gone_set_q[trk] || set_now;
      assign trk_wake_wbb_o[trk]  = cm_gone_wbb_q[trk] || mem_wbb_freed_i;
    end
  endgenerate

endmodule
