// Poisoned-line table

module apl_mem_poison (
    clk,
    rst_n,
    mem_pz_ins_i,
    mem_pz_ins_line_i,
    mem_pz_full_o,
    mem_pz_fail_i,
    mem_pz_fail_line_i,
    mem_pz_kill_i,
    mem_pz_kill_line_i,
    mem_pz_okay_i,
    mem_pz_okay_line_i,
    mem_pz_clear_i,
    mem_pz_clear_index_i,
    mem_pz_clear_line_o,
    mem_pz_look_line_i,
    mem_pz_look_hit_o,
    mem_pz_fwd_line_i,
    mem_pz_fwd_hit_o,
    mem_pz_valid_o,
    mem_pz_line_o
);

  `include "apl_cfg.vh"

  localparam integer POISON_W = $clog2(NUM_POISON);

  input wire clk;
  input wire rst_n;

  // Entry of a newly poisoned line, refused when no entry is free
  input wire mem_pz_ins_i;
  input wire [LINE_W-1:0] mem_pz_ins_line_i;
  output wire mem_pz_full_o;

  // Entry of a line whose memory write failed, which goes first
  input wire mem_pz_fail_i;
  input wire [LINE_W-1:0] mem_pz_fail_line_i;

  // Removal by line, for a Stash or MakeInvalid
  input wire mem_pz_kill_i;
  input wire [LINE_W-1:0] mem_pz_kill_line_i;

  // Removal by line, for a write of sound data answered OKAY
  input wire mem_pz_okay_i;
  input wire [LINE_W-1:0] mem_pz_okay_line_i;

  // Removal by index, for software
  input wire mem_pz_clear_i;
  input wire [POISON_W-1:0] mem_pz_clear_index_i;
  output wire [LINE_W-1:0] mem_pz_clear_line_o;

  // Lookup for reads from memory
  input wire [LINE_W-1:0] mem_pz_look_line_i;
  output wire mem_pz_look_hit_o;

  // Lookup for reads filled from the buffer
  input wire [LINE_W-1:0] mem_pz_fwd_line_i;
  output wire mem_pz_fwd_hit_o;

  // Table contents
  output wire [NUM_POISON-1:0] mem_pz_valid_o;
  output wire [NUM_POISON*LINE_W-1:0] mem_pz_line_o;

  reg [NUM_POISON-1:0] mem_pz_valid_q;
  reg [NUM_POISON*LINE_W-1:0] mem_pz_line_q;

  wire [NUM_POISON-1:0] mem_pz_ins_eq;
  wire [NUM_POISON-1:0] mem_pz_fail_eq;
  wire [NUM_POISON-1:0] mem_pz_kill_eq;
  wire [NUM_POISON-1:0] mem_pz_okay_eq;
  wire [NUM_POISON-1:0] mem_pz_look_eq;
  wire [NUM_POISON-1:0] mem_pz_fwd_eq;
  wire [NUM_POISON-1:0] mem_pz_clear_oh;
  wire [NUM_POISON-1:0] mem_pz_ins_oh;
  wire [NUM_POISON-1:0] mem_pz_fail_oh;
  wire mem_pz_free_found;
  wire [NUM_POISON-1:0] mem_pz_free_oh;
  wire [POISON_W-1:0] mem_pz_free_index_unused;
  wire mem_pz_next_found;
  wire [NUM_POISON-1:0] mem_pz_next_oh;
  wire [POISON_W-1:0] mem_pz_next_index_unused;
  wire mem_pz_fail_take;
  wire mem_pz_ins_found;
  wire [NUM_POISON-1:0] mem_pz_ins_free_oh;
  wire mem_pz_present;
  wire mem_pz_ins_killed;
  wire mem_pz_look_fail;
  wire mem_pz_okay_take;
  wire [NUM_POISON-1:0] mem_pz_okay_oh;

  genvar entry;
  integer index;

  // Compare every entry with the six lines
  generate
    for (entry = 0; entry < NUM_POISON; entry = entry + 1) begin : g_eq
      wire [LINE_W-1:0] entry_line;

      assign entry_line = mem_pz_line_q[entry*LINE_W+:LINE_W];
      assign mem_pz_ins_eq[entry] = mem_pz_valid_q[entry] && (entry_line == mem_pz_ins_line_i);
      assign mem_pz_fail_eq[entry] = mem_pz_valid_q[entry] && (entry_line == mem_pz_fail_line_i);
      assign mem_pz_kill_eq[entry] = mem_pz_valid_q[entry] && (entry_line == mem_pz_kill_line_i);
      assign mem_pz_okay_eq[entry] = mem_pz_valid_q[entry] && (entry_line == mem_pz_okay_line_i);
      assign mem_pz_look_eq[entry] = mem_pz_valid_q[entry] && (entry_line == mem_pz_look_line_i);
      assign mem_pz_fwd_eq[entry] = mem_pz_valid_q[entry] && (entry_line == mem_pz_fwd_line_i);
    end
  endgenerate

  assign mem_pz_fwd_hit_o    = |mem_pz_fwd_eq;
  assign mem_pz_clear_line_o = mem_pz_line_q[mem_pz_clear_index_i*LINE_W+:LINE_W];

  // Pick the two lowest free entries
  apl_low_one_hot #(
      .WIDTH(NUM_POISON)
  ) u_free_pick (
      .in_i     (~mem_pz_valid_q),
      .valid_o  (mem_pz_free_found),
      .one_hot_o(mem_pz_free_oh),
      .index_o  (mem_pz_free_index_unused)
  );

  apl_low_one_hot #(
      .WIDTH(NUM_POISON)
  ) u_next_pick (
      .in_i     (~mem_pz_valid_q & ~mem_pz_free_oh),
      .valid_o  (mem_pz_next_found),
      .one_hot_o(mem_pz_next_oh),
      .index_o  (mem_pz_next_index_unused)
  );

  // Enter a failed write's line first, into the lowest free entry
  // A removal in the same cycle does not drop it, because the removal may have been decided
  // before the write failed.
  assign mem_pz_fail_take = mem_pz_fail_i && !(|mem_pz_fail_eq) && mem_pz_free_found;
  assign mem_pz_fail_oh = mem_pz_free_oh & {NUM_POISON{mem_pz_fail_take}};

  // Remove the line of a good write unless a poisoned buffer line of it enters now
  // That insert comes from a younger write of the line, whose damaged data memory will hold,
  // and it finds the old entry present, so the entry must stay.
  assign mem_pz_okay_take = mem_pz_okay_i && !(mem_pz_ins_i && (mem_pz_ins_line_i == mem_pz_okay_line_i));
  assign mem_pz_okay_oh = mem_pz_okay_take ? mem_pz_okay_eq : {NUM_POISON{1'b0}};

  // Match a read against the failed line entering in this cycle, and not the line leaving
  // A read that found the write retiring at its lookup can issue in the cycle of the insert or
  // the removal, before the table shows it, so the lookup takes both into account.
  assign mem_pz_look_fail = mem_pz_fail_take && (mem_pz_fail_line_i == mem_pz_look_line_i);
  assign mem_pz_look_hit_o = (|(mem_pz_look_eq & ~mem_pz_okay_oh)) || mem_pz_look_fail;

  // Enter a poisoned buffer line into the next free entry unless the line is already there
  // The insert comes a cycle after its buffer write, so a removal of the same line in this
  // cycle was issued after it and drops it.
  assign mem_pz_present = (|mem_pz_ins_eq) ||
      (mem_pz_fail_i && (mem_pz_ins_line_i == mem_pz_fail_line_i));
  assign mem_pz_ins_found = mem_pz_fail_take ? mem_pz_next_found : mem_pz_free_found;
  assign mem_pz_ins_free_oh = mem_pz_fail_take ? mem_pz_next_oh : mem_pz_free_oh;
  assign mem_pz_ins_killed = mem_pz_kill_i && (mem_pz_ins_line_i == mem_pz_kill_line_i);
  assign mem_pz_full_o = mem_pz_ins_i && !mem_pz_present && !mem_pz_ins_found;
  assign mem_pz_ins_oh = mem_pz_ins_free_oh &
      {NUM_POISON{mem_pz_ins_i && !mem_pz_present && !mem_pz_ins_killed}};
  assign mem_pz_clear_oh = {{(NUM_POISON - 1) {1'b0}}, mem_pz_clear_i} << mem_pz_clear_index_i;

  // Removals apply to the old entries, so an insert in the same cycle stays
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_pz_valid_q <= {NUM_POISON{1'b0}};
    end else begin
      mem_pz_valid_q <= (mem_pz_valid_q & ~mem_pz_clear_oh & ~mem_pz_okay_oh &
          ~(mem_pz_kill_i ? mem_pz_kill_eq : {NUM_POISON{1'b0}})) |
          mem_pz_fail_oh | mem_pz_ins_oh;
    end
  end

  // Store the line of a new entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_pz_line_q <= {(NUM_POISON * LINE_W) {1'b0}};
    end else begin
      for (index = 0; index < NUM_POISON; index = index + 1) begin
        if (mem_pz_fail_oh[index]) begin
          mem_pz_line_q[index*LINE_W+:LINE_W] <= mem_pz_fail_line_i;
        end else if (mem_pz_ins_oh[index]) begin
          mem_pz_line_q[index*LINE_W+:LINE_W] <= mem_pz_ins_line_i;
        end
      end
    end
  end

  assign mem_pz_valid_o = mem_pz_valid_q;
  assign mem_pz_line_o  = mem_pz_line_q;

endmodule
