// Data array inbound path

module apl_data_in #(
    parameter integer SETS = 2048
) (
    clk,
    rst_n,
    ig_dat_valid_i,
    dt_dat_ready_o,
    ig_dat_i,
    ig_dat_elig_i,
    dt_in_in_dest_i,
    dt_arr_look_i,
    dt_wbb_look_i,
    dt_vic_unread_i,
    dt_pull_set_i,
    dt_pull_trk_i,
    dt_pull_hart_i,
    rspo_valid_i,
    rspo_op_i,
    rspo_trk_i,
    hm_snp_exp_i,
    dt_pull_sent_o,
    dt_pull_wait_o,
    dt_pull_hart_o,
    dt_in_take_oh_o,
    dt_in_grant_i,
    dt_rd_wbb_write_i,
    dt_amo_write_i,
    dt_in_done_ready_i,
    dt_i_wbb_wait_o,
    dt_i_want_o,
    dt_i_go_o,
    dt_i_write_o,
    dt_i_bank_o,
    dt_i_row_o,
    dt_i_trk_o,
    dt_i_last_o,
    dt_i_data_o,
    dt_i_wbb_write_o,
    dt_i_wbb_o,
    dt_amo_opnd_valid_o,
    dt_in_done_push_o,
    dt_in_done_o,
    dt_drsp_valid_o,
    dt_drsp_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;
  localparam integer IN_DEPTH = 2;

  `include "apl_data.vh"

  // Inbound queue entry
  localparam integer INF_FLIT_LSB = 0;
  localparam integer INF_DEST_LSB = INF_FLIT_LSB + DATI_FLIT_W;
  localparam integer INF_ADEST_LSB = INF_DEST_LSB + DEST_W;
  localparam integer INF_WBB_LSB = INF_ADEST_LSB + ADEST_W;
  localparam integer INF_TAKE_LSB = INF_WBB_LSB + WBB_W;
  localparam integer INF_HOLD_LSB = INF_TAKE_LSB + 1;
  localparam integer IN_ENTRY_W = INF_HOLD_LSB + 1;

  input wire clk;
  input wire rst_n;

  // DAT in flits, with their destination chosen as they are taken
  input wire ig_dat_valid_i;
  output wire dt_dat_ready_o;
  input wire [DATI_FLIT_W-1:0] ig_dat_i;
  input wire ig_dat_elig_i;
  input wire [DEST_W-1:0] dt_in_in_dest_i;
  input wire [ADEST_W-1:0] dt_arr_look_i;
  input wire [WBB_W-1:0] dt_wbb_look_i;

  // Victim beats not yet read out, indexed {tracker, beat}
  input wire [(1<<TRK_W)*BEATS_PER_LINE-1:0] dt_vic_unread_i;

  // WriteData expectations as their jobs are taken, and the snoop answers still awaited
  input wire dt_pull_set_i;
  input wire [TRK_W-1:0] dt_pull_trk_i;
  input wire [HART_W-1:0] dt_pull_hart_i;
  input wire [NUM_TRK*NUM_HARTS-1:0] hm_snp_exp_i;

  // RSP out flits as they leave the slice, for DataPull
  input wire rspo_valid_i;
  input wire [RSPO_OP_W-1:0] rspo_op_i;
  input wire [TRK_W-1:0] rspo_trk_i;

  // WriteData records for the look-up at the DAT in port
  output wire [NUM_TRK_ALL-1:0] dt_pull_sent_o;
  output wire [NUM_TRK_ALL*BEATS_PER_LINE-1:0] dt_pull_wait_o;
  output wire [NUM_TRK_ALL*HART_W-1:0] dt_pull_hart_o;

  // The beat at the input is an awaited answer, flagged at its tracker
  output wire [NUM_TRK_ALL-1:0] dt_in_take_oh_o;

  // Bank grant, the ports that the head shares and completion space
  input wire dt_in_grant_i;
  input wire dt_rd_wbb_write_i;
  input wire dt_amo_write_i;
  input wire dt_in_done_ready_i;

  // Head beat and its moves
  output wire dt_i_wbb_wait_o;
  output wire dt_i_want_o;
  output wire dt_i_go_o;
  output wire dt_i_write_o;
  output wire [BANK_W-1:0] dt_i_bank_o;
  output wire [ROW_ADDR_W-1:0] dt_i_row_o;
  output wire [TRK_W-1:0] dt_i_trk_o;
  output wire dt_i_last_o;
  output wire [DATA_W-1:0] dt_i_data_o;
  output wire dt_i_wbb_write_o;
  output wire [WBB_W-1:0] dt_i_wbb_o;
  output wire dt_amo_opnd_valid_o;
  output wire dt_in_done_push_o;
  output wire [DDONE_W-1:0] dt_in_done_o;

  // Snoop data report
  output wire dt_drsp_valid_o;
  output wire [DRSP_W-1:0] dt_drsp_o;

  wire [IN_ENTRY_W-1:0] dt_in_entry;
  wire [TRK_W-1:0] dt_in_in_trk;
  wire [HART_W-1:0] dt_in_in_hart;
  wire dt_in_in_last;
  wire dt_in_in_snp;
  wire dt_in_accept;
  wire [BEATS_PER_LINE-1:0] dt_in_in_beat;
  wire [NUM_TRK_ALL-1:0] dt_in_trk_oh;
  reg [NUM_TRK_ALL*BEATS_PER_LINE-1:0] dt_pull_wait_q;
  reg [NUM_TRK_ALL*HART_W-1:0] dt_pull_hart_q;
  reg [NUM_TRK_ALL-1:0] dt_pull_sent_q;
  wire dt_pull_out;
  wire [TRK_W-1:0] dt_pull_out_trk;
  reg [NUM_TRK*BEATS_PER_LINE-1:0] dt_snp_taken_q;
  reg [NUM_TRK*HART_W-1:0] dt_snp_hart_q;
  wire [NUM_TRK_ALL-1:0] dt_pull_ok_trk;
  wire [NUM_TRK_ALL-1:0] dt_snp_ok_trk;
  wire [NUM_TRK_ALL-1:0] dt_in_take_now_trk;
  wire [NUM_TRK_ALL-1:0] dt_in_take_trk;
  wire [NUM_TRK_ALL-1:0] dt_in_take_oh;
  reg dt_in_wait_q;
  reg dt_in_take_q;
  wire dt_in_take;
  wire dt_i_take;
  wire dt_snp_release;
  wire dt_in_use_amo;
  wire [1:0] dt_in_q_count;
  wire dt_i_valid;
  wire [IN_ENTRY_W-1:0] dt_i_entry;
  wire [DATI_FLIT_W-1:0] dt_i_flit;
  wire [DEST_W-1:0] dt_i_dest;
  wire [ADEST_W-1:0] dt_i_adest;
  wire [SET_W-1:0] dt_i_set;
  wire [WAY_W-1:0] dt_i_way;
  wire [TRK_W-1:0] dt_i_trk;
  wire dt_i_last;
  wire dt_i_amo;
  reg dt_ihead_valid_q;
  reg [TRK_W-1:0] dt_ihead_trk_q;
  reg [BEATS_PER_LINE-1:0] dt_ihead_unread_q;
  wire dt_i_hold;
  wire dt_i_release;
  wire dt_i_held;
  wire dt_i_needs_bank;
  wire dt_i_needs_wbb;
  wire dt_i_done_ok;
  wire dt_i_wbb_ok;
  wire dt_i_other_ok;
  wire dt_i_want;
  wire dt_i_go;
  wire dt_i_write;
  wire [BANK_W-1:0] dt_i_bank;
  wire [ROW_ADDR_W-1:0] dt_i_row;
  wire dt_in_done_push;
  wire [DDONE_W-1:0] dt_in_done;
  wire dt_amo_opnd_valid;
  reg dt_drsp_valid_q;
  reg [DRSP_W-1:0] dt_drsp_q;

  // Decode the beat
  assign dt_in_in_trk = ig_dat_i[DATIF_TRK_LSB+:TRK_W];
  assign dt_in_in_hart = ig_dat_i[DATIF_HART_LSB+:HART_W];
  assign dt_in_in_last = ig_dat_i[DATIF_BEAT_LSB];
  assign dt_in_in_snp = (ig_dat_i[DATIF_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP_DATA);
  assign dt_in_in_beat = {{(BEATS_PER_LINE - 1) {1'b0}}, 1'b1} << dt_in_in_last;
  assign dt_in_trk_oh = trk_all_one_hot(1'b1, dt_in_in_trk);
  assign dt_in_accept = ig_dat_valid_i && dt_dat_ready_o;

  // Judge the beat against the records of all trackers in parallel and let its tracker number
  // select last, because a decision taken after a look-up would reach every record late
  genvar entry;

  generate
    for (entry = 0; entry < NUM_TRK_ALL; entry = entry + 1) begin : g_judge
      wire [BEATS_PER_LINE-1:0] entry_wait;
      wire [HART_W-1:0] entry_pull_hart;

      assign entry_wait = dt_pull_wait_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE];
      assign entry_pull_hart = dt_pull_hart_q[entry*HART_W+:HART_W];

      // Take WriteData only from the pulled hart once its DataPull has left
      assign dt_pull_ok_trk[entry] = !dt_in_in_snp && dt_pull_sent_q[entry] &&
          entry_wait[dt_in_in_last] && (entry_pull_hart == dt_in_in_hart);

      // Take snoop data only from a snooped hart that has not answered, beat 0 into a free
      // record and beat 1 after its own beat 0. Only one hart can hold dirty data, so a second
      // hart's data to the same tracker is dropped rather than mixed into the line.
      if (entry < NUM_TRK) begin : g_snoop
        wire [BEATS_PER_LINE-1:0] entry_taken;
        wire [HART_W-1:0] entry_snp_hart;
        wire [NUM_HARTS-1:0] entry_exp;
        wire entry_first_ok;
        wire entry_second_ok;

        assign entry_taken = dt_snp_taken_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE];
        assign entry_snp_hart = dt_snp_hart_q[entry*HART_W+:HART_W];
        assign entry_exp = hm_snp_exp_i[entry*NUM_HARTS+:NUM_HARTS];
        assign entry_first_ok = !dt_in_in_last && (entry_taken == {BEATS_PER_LINE{1'b0}});
        assign entry_second_ok = dt_in_in_last &&
            (entry_taken == {{(BEATS_PER_LINE - 1) {1'b0}}, 1'b1}) &&
            (entry_snp_hart == dt_in_in_hart);
        assign dt_snp_ok_trk[entry] = dt_in_in_snp && entry_exp[dt_in_in_hart] &&
            (entry_first_ok || entry_second_ok);
      end else begin : g_no_snoop
        assign dt_snp_ok_trk[entry] = 1'b0;
      end
    end
  endgenerate

  // Drop a beat that nothing waited for when it reached the slice, even if its snoop or
  // DataPull has left since while it waited in the ingress buffer
  assign dt_in_take_now_trk = {NUM_TRK_ALL{ig_dat_elig_i}} & (dt_pull_ok_trk | dt_snp_ok_trk);

  // Keep the choice made for a beat that waits at the input, so that it and its destination
  // hold even when a snoop or an expectation for its tracker goes out meanwhile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_in_wait_q <= 1'b0;
      dt_in_take_q <= 1'b0;
    end else begin
      dt_in_wait_q <= ig_dat_valid_i && !dt_dat_ready_o;
      dt_in_take_q <= dt_in_take;
    end
  end

  // Select the judgement of the named tracker. Every tracker number has a WriteData record, so
  // the decode always flags one and a kept choice comes through it too.
  assign dt_in_take_trk = dt_in_wait_q ? {NUM_TRK_ALL{dt_in_take_q}} : dt_in_take_now_trk;
  assign dt_in_take_oh = dt_in_trk_oh & dt_in_take_trk;
  assign dt_in_take = |dt_in_take_oh;
  assign dt_in_take_oh_o = dt_in_take_oh;

  // Watch for DataPull leaving the slice
  assign dt_pull_out = rspo_valid_i && (rspo_op_i == RSPO_DATA_PULL);
  assign dt_pull_out_trk = rspo_trk_i;

  assign dt_pull_sent_o = dt_pull_sent_q;
  assign dt_pull_wait_o = dt_pull_wait_q;
  assign dt_pull_hart_o = dt_pull_hart_q;

  // Record WriteData expectations, cleared beat by beat and at once by an operand
  generate
    for (entry = 0; entry < NUM_TRK_ALL; entry = entry + 1) begin : g_pull
      localparam [TRK_W-1:0] ENTRY_TRK = entry;

      wire entry_set;
      wire entry_take;
      wire entry_sent;

      assign entry_set = dt_pull_set_i && (dt_pull_trk_i == ENTRY_TRK);
      assign entry_sent = dt_pull_out && (dt_pull_out_trk == ENTRY_TRK);
      assign entry_take = dt_in_accept && dt_in_take_oh[entry] && !dt_in_in_snp;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_pull_wait_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= {BEATS_PER_LINE{1'b0}};
        end else if (entry_set) begin
          dt_pull_wait_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= {BEATS_PER_LINE{1'b1}};
        end else if (entry_take) begin
          dt_pull_wait_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= dt_in_use_amo ?
              {BEATS_PER_LINE{1'b0}} :
              (dt_pull_wait_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] & ~dt_in_in_beat);
        end
      end

      // The expectation's job is taken before its DataPull goes out
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_pull_sent_q[entry] <= 1'b0;
        end else if (entry_set) begin
          dt_pull_sent_q[entry] <= 1'b0;
        end else if (entry_sent) begin
          dt_pull_sent_q[entry] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (entry_set) begin
          dt_pull_hart_q[entry*HART_W+:HART_W] <= dt_pull_hart_i;
        end
      end
    end
  endgenerate

  // Record the beats taken of one snoop answer per tracker until the collector has it
  assign dt_snp_release = dt_drsp_valid_q && dt_drsp_q[DRF_TAKE_LSB];

  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_snp
      localparam [TRK_W-1:0] ENTRY_TRK = entry;

      wire [BEATS_PER_LINE-1:0] entry_taken;
      wire [HART_W-1:0] entry_hart;
      wire [NUM_HARTS-1:0] entry_exp;
      wire entry_answered;
      wire entry_release;
      wire entry_record;

      assign entry_taken = dt_snp_taken_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE];
      assign entry_hart = dt_snp_hart_q[entry*HART_W+:HART_W];
      assign entry_exp = hm_snp_exp_i[entry*NUM_HARTS+:NUM_HARTS];

      // Free the record once the collector stops waiting for its hart, so that a beat 0
      // whose beat 1 never came does not block the tracker's later snoops
      assign entry_answered = !entry_exp[entry_hart];
      assign entry_release = (dt_snp_release &&
          (dt_drsp_q[DRF_TRK_LSB+:TRK_W] == ENTRY_TRK) &&
          (dt_drsp_q[DRF_HART_LSB+:HART_W] == entry_hart)) || entry_answered;
      assign entry_record = dt_in_accept && dt_in_take_oh[entry] && dt_in_in_snp;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_snp_taken_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= {BEATS_PER_LINE{1'b0}};
        end else if (entry_release || entry_record) begin
          dt_snp_taken_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <=
              (entry_release ? {BEATS_PER_LINE{1'b0}} : entry_taken) |
              (entry_record ? dt_in_in_beat : {BEATS_PER_LINE{1'b0}});
        end
      end

      always @(posedge clk) begin
        if (entry_record) begin
          dt_snp_hart_q[entry*HART_W+:HART_W] <= dt_in_in_hart;
        end
      end
    end
  endgenerate

  // Queue the flit with its destination, none for a beat that nothing waits for
  assign dt_in_entry[INF_FLIT_LSB+:DATI_FLIT_W] = ig_dat_i;
  assign dt_in_entry[INF_DEST_LSB+:DEST_W] = dt_in_take ? dt_in_in_dest_i : DEST_NONE;
  assign dt_in_entry[INF_TAKE_LSB] = dt_in_take;
  // Clear the array and buffer fields of an operand, whose tracker can add a deposit
  // destination while the flit waits for the queue
  assign dt_in_entry[INF_ADEST_LSB+:ADEST_W] = dt_in_use_amo ? {ADEST_W{1'b0}} : dt_arr_look_i;
  assign dt_in_entry[INF_WBB_LSB+:WBB_W] = dt_in_use_amo ? {WBB_W{1'b0}} : dt_wbb_look_i;
  assign dt_in_entry[INF_HOLD_LSB] = dt_vic_unread_i[{dt_in_in_trk, dt_in_in_last}];

  assign dt_in_use_amo = (dt_in_in_dest_i == DEST_AMO);

  // The hold bit of a waiting beat can fall as its victim beat is read out, and apl_data_chk
  // checks that the rest of the entry holds
  apl_fifo #(
      .WIDTH        (IN_ENTRY_W),
      .DEPTH        (IN_DEPTH),
      .IN_MAY_CHANGE(1)
  ) u_in_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ig_dat_valid_i),
      .in_ready_o (dt_dat_ready_o),
      .in_data_i  (dt_in_entry),
      .out_valid_o(dt_i_valid),
      .out_ready_i(dt_i_go),
      .out_data_o (dt_i_entry),
      .count_o    (dt_in_q_count)
  );

  assign dt_i_flit  = dt_i_entry[INF_FLIT_LSB+:DATI_FLIT_W];
  assign dt_i_dest  = dt_i_entry[INF_DEST_LSB+:DEST_W];
  assign dt_i_adest = dt_i_entry[INF_ADEST_LSB+:ADEST_W];
  assign dt_i_set   = dt_i_adest[ADF_SET_LSB+:SET_W];
  assign dt_i_way   = dt_i_adest[ADF_WAY_LSB+:WAY_W];
  assign dt_i_trk   = dt_i_flit[DATIF_TRK_LSB+:TRK_W];
  assign dt_i_last  = dt_i_flit[DATIF_BEAT_LSB];
  assign dt_i_amo   = (dt_i_dest == DEST_AMO);
  assign dt_i_take  = dt_i_entry[INF_TAKE_LSB];
  apl_data_place #(
      .SETS(SETS)
  ) u_in_place (
      .dt_set_i (dt_i_set),
      .dt_way_i (dt_i_way),
      .dt_beat_i(dt_i_last),
      .dt_bank_o(dt_i_bank),
      .dt_row_o (dt_i_row)
  );

  // Hold an array beat of a tracker whose dirty victim beat is unread, as for fills. The held
  // beat blocks the queue behind it, which is safe because its tracker asks for the data only
  // once the read-out job is in the array, and no read waits for the inbound queue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_ihead_valid_q  <= 1'b0;
      dt_ihead_unread_q <= {BEATS_PER_LINE{1'b1}};
    end else begin
      dt_ihead_valid_q  <= dt_i_valid;
      dt_ihead_unread_q <= dt_vic_unread_i[dt_i_trk*BEATS_PER_LINE+:BEATS_PER_LINE];
    end
  end

  always @(posedge clk) begin
    dt_ihead_trk_q <= dt_i_trk;
  end

  assign dt_i_hold = dt_i_entry[INF_HOLD_LSB];
  assign dt_i_release = dt_ihead_valid_q && !dt_ihead_unread_q[dt_i_last] &&
      (dt_ihead_trk_q == dt_i_trk);

  // An inbound beat needs its bank or the writeback port, and completion space. An atomic's
  // operand is one beat and goes to the operand store.
  assign dt_i_needs_bank = (dt_i_dest == DEST_ARRAY) && dt_i_adest[ADF_TO_ARRAY_LSB];
  assign dt_i_held = dt_i_valid && dt_i_needs_bank && dt_i_hold && !dt_i_release;
  assign dt_i_needs_wbb = (dt_i_dest == DEST_WBB);
  assign dt_i_done_ok = !(dt_i_last || dt_i_amo) || (dt_i_dest == DEST_NONE) || dt_in_done_ready_i;
  assign dt_i_wbb_ok = !dt_i_needs_wbb || !dt_rd_wbb_write_i;
  assign dt_i_other_ok = dt_i_done_ok && dt_i_wbb_ok;
  assign dt_i_want = dt_i_valid && dt_i_needs_bank && !dt_i_held && dt_i_other_ok && !dt_amo_write_i;
  assign dt_i_go = dt_i_valid && !dt_i_held && dt_i_other_ok && (!dt_i_needs_bank || dt_in_grant_i);
  assign dt_i_write = dt_i_go && dt_i_needs_bank;

  assign dt_in_done_push = dt_i_go && (dt_i_last || dt_i_amo) && (dt_i_dest != DEST_NONE);
  assign dt_in_done[DDF_KIND_LSB+:DJK_W] = dt_i_needs_wbb ? DJK_EXP_WBB :
      (dt_i_amo ? DJK_EXP_AMO : DJK_EXP_ARRAY);
  assign dt_in_done[DDF_TRK_LSB+:TRK_W] = dt_i_trk;
  assign dt_in_done[DDF_ERR_LSB] = 1'b0;
  assign dt_amo_opnd_valid = dt_i_go && dt_i_amo;

  assign dt_i_wbb_wait_o = dt_i_valid && dt_i_needs_wbb;
  assign dt_i_want_o = dt_i_want;
  assign dt_i_go_o = dt_i_go;
  assign dt_i_write_o = dt_i_write;
  assign dt_i_bank_o = dt_i_bank;
  assign dt_i_row_o = dt_i_row;
  assign dt_i_trk_o = dt_i_trk;
  assign dt_i_last_o = dt_i_last;
  assign dt_i_data_o = dt_i_flit[DATIF_DATA_LSB+:DATA_W];
  assign dt_i_wbb_write_o = dt_i_go && dt_i_needs_wbb;
  assign dt_i_wbb_o = dt_i_entry[INF_WBB_LSB+:WBB_W];
  assign dt_amo_opnd_valid_o = dt_amo_opnd_valid;
  assign dt_in_done_push_o = dt_in_done_push;
  assign dt_in_done_o = dt_in_done;

  // Report snoop data once both beats are stored. A dropped answer is reported too, flagged so
  // that the collector logs it even when its snoop has gone out since the drop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_drsp_valid_q <= 1'b0;
    end else begin
      dt_drsp_valid_q <= dt_i_go && dt_i_last &&
          (dt_i_flit[DATIF_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP_DATA);
    end
  end

  always @(posedge clk) begin
    if (dt_i_go && dt_i_last) begin
      dt_drsp_q[DRF_TRK_LSB+:TRK_W] <= dt_i_trk;
      dt_drsp_q[DRF_HART_LSB+:HART_W] <= dt_i_flit[DATIF_HART_LSB+:HART_W];
      dt_drsp_q[DRF_STATE_LSB] <= dt_i_flit[DATIF_STATE_LSB];
      dt_drsp_q[DRF_DIRTY_LSB] <= dt_i_flit[DATIF_DIRTY_LSB];
      dt_drsp_q[DRF_FWD_LSB] <= dt_i_flit[DATIF_FWD_LSB];
      dt_drsp_q[DRF_TAKE_LSB] <= dt_i_take;
    end
  end

  assign dt_drsp_valid_o = dt_drsp_valid_q;
  assign dt_drsp_o = dt_drsp_q;


endmodule
