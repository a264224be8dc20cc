// Data array fill path

module apl_data_fill #(
    parameter integer SETS = 2048
) (
    clk,
    rst_n,
    mem_fill_valid_i,
    dt_fill_ready_o,
    mem_fill_i,
    dt_fdest_look_valid_i,
    dt_fdest_look_i,
    dt_fhead_look_valid_i,
    dt_fhead_look_i,
    dt_vic_unread_i,
    dt_fill_grant_i,
    dt_out_room_i,
    dt_fill_done_ready_i,
    dt_f_pending_o,
    dt_f_trk_o,
    dt_f_last_o,
    dt_f_want_o,
    dt_f_go_o,
    dt_f_write_o,
    dt_f_bank_o,
    dt_f_row_o,
    dt_f_data_o,
    dt_f_out_push_o,
    dt_f_flit_o,
    dt_fill_done_push_o,
    dt_fill_done_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;
  localparam integer FILL_DEPTH = 2;

  `include "apl_data.vh"

  // Fill queue entry
  localparam integer FIF_FILL_LSB = 0;
  localparam integer FIF_HOLD_LSB = FIF_FILL_LSB + FILL_W;
  localparam integer FIF_FDEST_LSB = FIF_HOLD_LSB + 1;
  localparam integer FIF_SEEN_LSB = FIF_FDEST_LSB + FDEST_W;
  localparam integer FILL_ENTRY_W = FIF_SEEN_LSB + 1;

  input wire clk;
  input wire rst_n;

  // Fill beats, with the destination of the beat taken and of the head
  input wire mem_fill_valid_i;
  output wire dt_fill_ready_o;
  input wire [FILL_W-1:0] mem_fill_i;
  input wire dt_fdest_look_valid_i;
  input wire [FDEST_W-1:0] dt_fdest_look_i;
  input wire dt_fhead_look_valid_i;
  input wire [FDEST_W-1:0] dt_fhead_look_i;

  // Victim beats not yet read out, indexed {tracker, beat}
  input wire [(1<<TRK_W)*BEATS_PER_LINE-1:0] dt_vic_unread_i;

  // Bank grant, DAT out room and completion space
  input wire dt_fill_grant_i;
  input wire dt_out_room_i;
  input wire dt_fill_done_ready_i;

  // Head beat and its moves
  output wire dt_f_pending_o;
  output wire [TRK_W-1:0] dt_f_trk_o;
  output wire dt_f_last_o;
  output wire dt_f_want_o;
  output wire dt_f_go_o;
  output wire dt_f_write_o;
  output wire [BANK_W-1:0] dt_f_bank_o;
  output wire [ROW_ADDR_W-1:0] dt_f_row_o;
  output wire [DATA_W-1:0] dt_f_data_o;
  output wire dt_f_out_push_o;
  output wire [DATO_FLIT_W-1:0] dt_f_flit_o;
  output wire dt_fill_done_push_o;
  output wire [DDONE_W-1:0] dt_fill_done_o;

  wire [FILL_ENTRY_W-1:0] dt_fill_entry;
  wire dt_fill_accept;
  wire [TRK_W-1:0] dt_fill_in_trk;
  wire dt_fill_in_last;
  wire dt_fill_in_err;
  reg [NUM_TRK-1:0] dt_fill_seen_q;
  wire [(1<<TRK_W)-1:0] dt_fill_seen_pad;
  wire [1:0] dt_fill_q_count;
  wire dt_f_valid;
  wire [FILL_ENTRY_W-1:0] dt_f_entry;
  wire [TRK_W-1:0] dt_f_trk;
  wire dt_f_last;
  wire dt_f_beat_err;
  wire [DATA_W-1:0] dt_f_data;
  reg dt_head_valid_q;
  reg [TRK_W-1:0] dt_head_trk_q;
  reg [FDEST_W-1:0] dt_head_dest_q;
  reg [BEATS_PER_LINE-1:0] dt_head_unread_q;
  wire dt_f_hold;
  wire dt_f_release;
  wire dt_f_held;
  wire [FDEST_W-1:0] dt_f_dest;
  wire [SET_W-1:0] dt_f_set;
  wire [WAY_W-1:0] dt_f_way;
  wire dt_f_err;
  wire dt_f_needs_bank;
  wire dt_f_needs_out;
  wire dt_f_done_ok;
  wire dt_f_out_ok;
  wire dt_f_other_ok;
  wire dt_f_want;
  wire dt_f_go;
  wire dt_f_write;
  wire dt_f_out_push;
  wire [BANK_W-1:0] dt_f_bank;
  wire [ROW_ADDR_W-1:0] dt_f_row;
  wire [DATO_FLIT_W-1:0] dt_f_flit;
  wire dt_fill_done_push;
  wire [DDONE_W-1:0] dt_fill_done;

  // Look up a fill beat's destination as it is taken
  assign dt_fill_in_trk = mem_fill_i[FLF_TRK_LSB+:TRK_W];
  assign dt_fill_in_last = mem_fill_i[FLF_BEAT_LSB];
  assign dt_fill_in_err = mem_fill_i[FLF_ERR_LSB];
  assign dt_fill_accept = mem_fill_valid_i && dt_fill_ready_o;
  assign dt_fill_entry[FIF_FILL_LSB+:FILL_W] = mem_fill_i;
  assign dt_fill_entry[FIF_HOLD_LSB] = !dt_fdest_look_valid_i ||
      dt_vic_unread_i[{dt_fill_in_trk, dt_fill_in_last}];
  assign dt_fill_entry[FIF_FDEST_LSB+:FDEST_W] = dt_fdest_look_i;
  assign dt_fill_entry[FIF_SEEN_LSB] = dt_fill_in_last && dt_fill_seen_pad[dt_fill_in_trk];

  // Remember a bad first beat for the second
  assign dt_fill_seen_pad = {{((1 << TRK_W) - NUM_TRK) {1'b0}}, dt_fill_seen_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_fill_seen_q <= {NUM_TRK{1'b0}};
    end else if (dt_fill_accept && !dt_fill_in_last) begin
      dt_fill_seen_q[dt_fill_in_trk] <= dt_fill_in_err;
    end
  end

  apl_fifo #(
      .IN_MAY_CHANGE(1),
      .WIDTH(FILL_ENTRY_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mem_fill_valid_i),
      .in_ready_o (dt_fill_ready_o),
      .in_data_i  (dt_fill_entry),
      .out_valid_o(dt_f_valid),
      .out_ready_i(dt_f_go),
      .out_data_o (dt_f_entry),
      .count_o    (dt_fill_q_count)
  );

  assign dt_f_trk = dt_f_entry[FIF_FILL_LSB+FLF_TRK_LSB+:TRK_W];
  assign dt_f_last = dt_f_entry[FIF_FILL_LSB+FLF_BEAT_LSB];
  assign dt_f_beat_err = dt_f_entry[FIF_FILL_LSB+FLF_ERR_LSB];
  assign dt_f_data = dt_f_entry[FIF_FILL_LSB+FLF_DATA_LSB+:DATA_W];

  // A fill beat is held when its expectation is not registered yet, which happens when the
  // memory read overtook it, or while the victim beat in its way waits to be read out. The
  // head is looked up again every cycle and registered, and the beat moves once both have
  // cleared. Unread flags only fall while a fill is queued, so the second beat may use the
  // flags registered for the first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_head_valid_q  <= 1'b0;
      dt_head_unread_q <= {BEATS_PER_LINE{1'b1}};
    end else begin
      dt_head_valid_q  <= dt_f_valid && dt_fhead_look_valid_i;
      dt_head_unread_q <= dt_vic_unread_i[dt_f_trk*BEATS_PER_LINE+:BEATS_PER_LINE];
    end
  end

  always @(posedge clk) begin
    dt_head_trk_q  <= dt_f_trk;
    dt_head_dest_q <= dt_fhead_look_i;
  end

  assign dt_f_hold = dt_f_entry[FIF_HOLD_LSB];
  assign dt_f_release = dt_head_valid_q && !dt_head_unread_q[dt_f_last] &&
      (dt_head_trk_q == dt_f_trk);
  assign dt_f_held = dt_f_hold && !dt_f_release;
  assign dt_f_dest = dt_f_hold ? dt_head_dest_q : dt_f_entry[FIF_FDEST_LSB+:FDEST_W];
  assign dt_f_set = dt_f_dest[FDF_SET_LSB+:SET_W];
  assign dt_f_way = dt_f_dest[FDF_WAY_LSB+:WAY_W];
  assign dt_f_err = dt_f_beat_err || dt_f_dest[FDF_ERR_LSB] || dt_f_entry[FIF_SEEN_LSB];
  apl_data_place #(
      .SETS(SETS)
  ) u_fill_place (
      .dt_set_i (dt_f_set),
      .dt_way_i (dt_f_way),
      .dt_beat_i(dt_f_last),
      .dt_bank_o(dt_f_bank),
      .dt_row_o (dt_f_row)
  );

  // A fill beat needs its bank, a DAT out slot for the requester and completion space
  assign dt_f_needs_bank = dt_f_dest[FDF_TO_ARRAY_LSB] && !dt_f_beat_err;
  assign dt_f_needs_out = dt_f_dest[FDF_TO_HART_LSB];
  assign dt_f_done_ok = !dt_f_last || dt_fill_done_ready_i;
  assign dt_f_out_ok = !dt_f_needs_out || dt_out_room_i;
  assign dt_f_other_ok = dt_f_done_ok && dt_f_out_ok;
  assign dt_f_want = dt_f_valid && !dt_f_held && dt_f_needs_bank && dt_f_other_ok;
  assign dt_f_go = dt_f_valid && !dt_f_held && dt_f_other_ok && (!dt_f_needs_bank || dt_fill_grant_i);
  assign dt_f_write = dt_f_go && dt_f_needs_bank;
  assign dt_f_out_push = dt_f_go && dt_f_needs_out;

  assign dt_f_flit[DATOF_OP_LSB+:DATO_OP_W] = DATO_COMP_DATA;
  assign dt_f_flit[DATOF_HART_LSB+:HART_W] = dt_f_dest[FDF_HART_LSB+:HART_W];
  assign dt_f_flit[DATOF_TXN_LSB+:TXN_W] = dt_f_dest[FDF_TXN_LSB+:TXN_W];
  assign dt_f_flit[DATOF_TRK_LSB+:TRK_W] = dt_f_trk;
  assign dt_f_flit[DATOF_BEAT_LSB+:BEAT_W] = dt_f_last;
  assign dt_f_flit[DATOF_GRANT_LSB+:GRANT_W] = dt_f_dest[FDF_GRANT_LSB+:GRANT_W];
  assign dt_f_flit[DATOF_ERR_LSB] = dt_f_err;
  assign dt_f_flit[DATOF_DATA_LSB+:DATA_W] = dt_f_data;

  assign dt_fill_done_push = dt_f_go && dt_f_last;
  assign dt_fill_done[DDF_KIND_LSB+:DJK_W] = DJK_EXP_FILL;
  assign dt_fill_done[DDF_TRK_LSB+:TRK_W] = dt_f_trk;
  assign dt_fill_done[DDF_ERR_LSB] = dt_f_err;

  assign dt_f_pending_o = dt_f_valid && !dt_f_held;
  assign dt_f_trk_o = dt_f_trk;
  assign dt_f_last_o = dt_f_last;
  assign dt_f_want_o = dt_f_want;
  assign dt_f_go_o = dt_f_go;
  assign dt_f_write_o = dt_f_write;
  assign dt_f_bank_o = dt_f_bank;
  assign dt_f_row_o = dt_f_row;
  assign dt_f_data_o = dt_f_data;
  assign dt_f_out_push_o = dt_f_out_push;
  assign dt_f_flit_o = dt_f_flit;
  assign dt_fill_done_push_o = dt_fill_done_push;
  assign dt_fill_done_o = dt_fill_done;

endmodule
