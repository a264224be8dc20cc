// Far atomic unit

module apl_amo #(
    parameter integer ECC_EN = 1,
    parameter integer CTX_W  = 8
) (
    clk,
    rst_n,
    ig_amo_attr_valid_i,
    ig_amo_attr_trk_i,
    ig_amo_attr_i,
    dt_amo_opnd_valid_i,
    dt_amo_opnd_trk_i,
    dt_amo_opnd_i,
    dt_amo_look_trk_i,
    am_look_beat_o,
    dt_amo_valid_s1_i,
    dt_amo_err_s1_i,
    dt_amo_trk_s1_i,
    dt_amo_ctx_s1_i,
    dt_amo_row_s2_i,
    am_valid_s3_o,
    am_push_s3_o,
    am_fail_s3_o,
    am_old_s3_o,
    am_ctx_s3_o,
    am_valid_s5_o,
    am_fail_s5_o,
    am_row_s5_o,
    am_ctx_s5_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer CHECK_BITS = (ECC_EN != 0) ? DATA_ECC_W : 0;
  localparam integer ROW_W = DATA_W + CHECK_BITS;
  localparam integer ECC_WORDS = DATA_W / ECC_WORD_W;
  localparam integer WORD_SEL_W = $clog2(ECC_WORDS);
  localparam integer HALF_W = AMO_DATA_W / 2;

  // Adds and compares run in 16-bit chunks, joined in the next stage
  localparam integer CHUNK_W = 16;
  localparam integer CHUNKS = AMO_DATA_W / CHUNK_W;

  // Byte offset bits that pick the word, the half word and the beat
  localparam integer OFFSET_HALF = 2;
  localparam integer OFFSET_WORD = 3;
  localparam integer OFFSET_BEAT = OFFSET_WORD + WORD_SEL_W;

  input wire clk;
  input wire rst_n;

  // Attributes from decode, operand from the hart's WriteData
  input wire ig_amo_attr_valid_i;
  input wire [TRK_W-1:0] ig_amo_attr_trk_i;
  input wire [AMO_ATTR_W-1:0] ig_amo_attr_i;
  input wire dt_amo_opnd_valid_i;
  input wire [TRK_W-1:0] dt_amo_opnd_trk_i;
  input wire [AMO_DATA_W-1:0] dt_amo_opnd_i;

  // Beat of a tracker's atomic, for the read slots
  input wire [TRK_W-1:0] dt_amo_look_trk_i;
  output wire am_look_beat_o;

  // Job at the bank read with the context that the data array needs back, and its beat a cycle
  // later
  input wire dt_amo_valid_s1_i;
  input wire dt_amo_err_s1_i;
  input wire [TRK_W-1:0] dt_amo_trk_s1_i;
  input wire [CTX_W-1:0] dt_amo_ctx_s1_i;
  input wire [ROW_W-1:0] dt_amo_row_s2_i;

  // Old value, and the new beat in the write cycle
  output wire am_valid_s3_o;
  output wire am_push_s3_o;
  output wire am_fail_s3_o;
  output wire [AMO_DATA_W-1:0] am_old_s3_o;
  output wire [CTX_W-1:0] am_ctx_s3_o;
  output wire am_valid_s5_o;
  output wire am_fail_s5_o;
  output wire [ROW_W-1:0] am_row_s5_o;
  output wire [CTX_W-1:0] am_ctx_s5_o;

  // Operand store
  reg [AMO_ATTR_W-1:0] am_attr_q[0:NUM_TRK-1];
  reg [AMO_DATA_W-1:0] am_opnd_q[0:NUM_TRK-1];
  wire [(1<<TRK_W)*AMO_ATTR_W-1:0] am_attr_flat;
  wire [(1<<TRK_W)*AMO_DATA_W-1:0] am_opnd_flat;
  wire [AMO_ATTR_W-1:0] am_look_attr;

  // Store read
  reg am_valid_s2_q;
  reg am_err_s2_q;
  reg [CTX_W-1:0] am_ctx_s2_q;
  reg [AMO_ATTR_W-1:0] am_attr_s2_q;
  reg [AMO_DATA_W-1:0] am_opnd_s2_q;

  // Check, correction and selection
  wire [DATA_W-1:0] am_data_s2;
  wire am_double_s2;
  wire [AMO_OP_W-1:0] am_op_s2;
  wire am_size4_s2;
  wire [WORD_SEL_W-1:0] am_word_sel_s2;
  wire am_half_s2;
  wire [AMO_DATA_W-1:0] am_word_s2;
  wire [HALF_W-1:0] am_half_value_s2;
  wire [AMO_DATA_W-1:0] am_old_s2;
  wire [AMO_DATA_W-1:0] am_opnd_s2;
  reg am_valid_s3_q;
  reg am_push_s3_q;
  reg am_err_s3_q;
  reg [CTX_W-1:0] am_ctx_s3_q;
  reg am_double_s3_q;
  reg [AMO_OP_W-1:0] am_op_s3_q;
  reg am_size4_s3_q;
  reg [WORD_SEL_W-1:0] am_word_sel_s3_q;
  reg am_half_s3_q;
  reg [AMO_DATA_W-1:0] am_old_s3_q;
  reg [AMO_DATA_W-1:0] am_opnd_s3_q;
  reg [DATA_W-1:0] am_data_s3_q;

  // Add and compare
  wire [CHUNKS*(CHUNK_W+1)-1:0] am_sum_s3;
  wire [CHUNKS*(CHUNK_W+1)-1:0] am_sum_carry_s3;
  wire [CHUNKS-1:0] am_less_s3;
  wire [CHUNKS-1:0] am_equal_s3;
  wire am_top_less_signed_s3;
  wire [AMO_DATA_W-1:0] am_logic_s3;
  reg am_valid_s4_q;
  reg am_fail_s4_q;
  reg [CTX_W-1:0] am_ctx_s4_q;
  reg [AMO_OP_W-1:0] am_op_s4_q;
  reg am_size4_s4_q;
  reg [WORD_SEL_W-1:0] am_word_sel_s4_q;
  reg am_half_s4_q;
  reg [AMO_DATA_W-1:0] am_old_s4_q;
  reg [AMO_DATA_W-1:0] am_opnd_s4_q;
  reg [CHUNKS*(CHUNK_W+1)-1:0] am_sum_s4_q;
  reg [CHUNKS*(CHUNK_W+1)-1:0] am_sum_carry_s4_q;
  reg [CHUNKS-1:0] am_less_s4_q;
  reg [CHUNKS-1:0] am_equal_s4_q;
  reg am_top_less_signed_s4_q;
  reg [AMO_DATA_W-1:0] am_logic_s4_q;
  reg [DATA_W-1:0] am_data_s4_q;

  // Select and merge
  reg [AMO_DATA_W-1:0] am_sum_s4;
  reg am_carry_s4;
  wire am_signed_s4;
  reg am_less_s4;
  reg [AMO_DATA_W-1:0] am_new_s4;
  wire [AMO_DATA_W-1:0] am_word_s4;
  wire [AMO_DATA_W-1:0] am_merged_s4;
  reg [DATA_W-1:0] am_beat_s4;
  reg am_valid_s5_q;
  reg am_fail_s5_q;
  reg [CTX_W-1:0] am_ctx_s5_q;
  reg [WORD_SEL_W-1:0] am_word_sel_s5_q;
  reg [AMO_DATA_W-1:0] am_merged_s5_q;
  reg [DATA_W-1:0] am_data_s5_q;

  genvar entry;
  genvar word;
  genvar chunk;
  integer index;

  // Write the store
  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_store
      localparam integer ENTRY_ID = entry;

      always @(posedge clk) begin
        if (ig_amo_attr_valid_i && (ig_amo_attr_trk_i == ENTRY_ID[TRK_W-1:0])) begin
          am_attr_q[entry] <= ig_amo_attr_i;
        end
        if (dt_amo_opnd_valid_i && (dt_amo_opnd_trk_i == ENTRY_ID[TRK_W-1:0])) begin
          am_opnd_q[entry] <= dt_amo_opnd_i;
        end
      end
    end
  endgenerate

  // Read the store by tracker, padding the mux past the last entry
  generate
    for (entry = 0; entry < (1 << TRK_W); entry = entry + 1) begin : g_flat
      if (entry < NUM_TRK) begin : g_used
        assign am_attr_flat[entry*AMO_ATTR_W+:AMO_ATTR_W] = am_attr_q[entry];
        assign am_opnd_flat[entry*AMO_DATA_W+:AMO_DATA_W] = am_opnd_q[entry];
      end else begin : g_pad
        assign am_attr_flat[entry*AMO_ATTR_W+:AMO_ATTR_W] = {AMO_ATTR_W{1'b0}};
        assign am_opnd_flat[entry*AMO_DATA_W+:AMO_DATA_W] = {AMO_DATA_W{1'b0}};
      end
    end
  endgenerate

  assign am_look_attr   = am_attr_flat[dt_amo_look_trk_i*AMO_ATTR_W+:AMO_ATTR_W];
  assign am_look_beat_o = am_look_attr[AMF_OFFSET_LSB+OFFSET_BEAT];

  // Register the entry while the bank is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      am_valid_s2_q <= 1'b0;
    end else begin
      am_valid_s2_q <= dt_amo_valid_s1_i;
    end
  end

  always @(posedge clk) begin
    if (dt_amo_valid_s1_i) begin
      am_err_s2_q  <= dt_amo_err_s1_i;
      am_ctx_s2_q  <= dt_amo_ctx_s1_i;
      am_attr_s2_q <= am_attr_flat[dt_amo_trk_s1_i*AMO_ATTR_W+:AMO_ATTR_W];
      am_opnd_s2_q <= am_opnd_flat[dt_amo_trk_s1_i*AMO_DATA_W+:AMO_DATA_W];
    end
  end

  // Check and correct the beat, and carry its check bits to the write
  generate
    if (ECC_EN != 0) begin : g_ecc
      wire [  ECC_WORDS-1:0] am_word_double;
      wire [ CHECK_BITS-1:0] am_check_s2;
      reg  [ CHECK_BITS-1:0] am_check_s3_q;
      reg  [ CHECK_BITS-1:0] am_check_s4_q;
      reg  [ CHECK_BITS-1:0] am_check_s5_q;
      wire [ECC_CHECK_W-1:0] am_merged_check;
      reg  [ CHECK_BITS-1:0] am_check_s5;

      for (word = 0; word < ECC_WORDS; word = word + 1) begin : g_word
        // Errors are logged from the read path, so the decoder's flags go unread
        wire [ECC_CHECK_W:0] am_word_unused;

        apl_secded_dec #(
            .WIDTH  (ECC_WORD_W),
            .CHECK_W(ECC_CHECK_W)
        ) u_dec (
            .data_i    (dt_amo_row_s2_i[word*ECC_WORD_W+:ECC_WORD_W]),
            .check_i   (dt_amo_row_s2_i[DATA_W+word*ECC_CHECK_W+:ECC_CHECK_W]),
            .data_o    (am_data_s2[word*ECC_WORD_W+:ECC_WORD_W]),
            .check_o   (am_check_s2[word*ECC_CHECK_W+:ECC_CHECK_W]),
            .single_o  (am_word_unused[ECC_CHECK_W]),
            .double_o  (am_word_double[word]),
            .syndrome_o(am_word_unused[ECC_CHECK_W-1:0])
        );
      end

      assign am_double_s2 = |am_word_double;

      always @(posedge clk) begin
        if (am_valid_s2_q) begin
          am_check_s3_q <= am_check_s2;
        end
        if (am_valid_s3_q) begin
          am_check_s4_q <= am_check_s3_q;
        end
        if (am_valid_s4_q) begin
          am_check_s5_q <= am_check_s4_q;
        end
      end

      // Encode the new word in the write cycle
      apl_secded_enc #(
          .WIDTH  (ECC_WORD_W),
          .CHECK_W(ECC_CHECK_W)
      ) u_enc (
          .data_i (am_merged_s5_q),
          .check_o(am_merged_check)
      );

      always @* begin
        am_check_s5 = am_check_s5_q;
        am_check_s5[am_word_sel_s5_q*ECC_CHECK_W+:ECC_CHECK_W] = am_merged_check;
      end

      assign am_row_s5_o = {am_check_s5, am_data_s5_q};
    end else begin : g_plain
      wire am_plain_unused;

      assign am_plain_unused = ^{am_merged_s5_q, am_word_sel_s5_q};
      assign am_data_s2 = dt_amo_row_s2_i;
      assign am_double_s2 = 1'b0;
      assign am_row_s5_o = am_data_s5_q;
    end
  endgenerate

  // Select the addressed bytes and extend them
  assign am_op_s2 = am_attr_s2_q[AMF_OP_LSB+:AMO_OP_W];
  assign am_size4_s2 = (am_attr_s2_q[AMF_SIZE_LSB+:AMO_SIZE_W] == AMO_SIZE_4);
  assign am_word_sel_s2 = am_attr_s2_q[AMF_OFFSET_LSB+OFFSET_WORD+:WORD_SEL_W];
  assign am_half_s2 = am_attr_s2_q[AMF_OFFSET_LSB+OFFSET_HALF];
  assign am_word_s2 = am_data_s2[am_word_sel_s2*AMO_DATA_W+:AMO_DATA_W];
  assign am_half_value_s2 = am_half_s2 ? am_word_s2[HALF_W+:HALF_W] : am_word_s2[0+:HALF_W];
  assign am_old_s2 = am_size4_s2 ? {{HALF_W{am_half_value_s2[HALF_W-1]}}, am_half_value_s2} : am_word_s2;
  assign am_opnd_s2 = am_size4_s2 ? {{HALF_W{am_opnd_s2_q[HALF_W-1]}}, am_opnd_s2_q[0+:HALF_W]} :
      am_opnd_s2_q;

  // Copy the stage valid for the data array's DAT out push, whose path reaches the store's write
  // enables, so that the push does not start at the register that enables the whole next stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      am_valid_s3_q <= 1'b0;
      am_push_s3_q  <= 1'b0;
    end else begin
      am_valid_s3_q <= am_valid_s2_q;
      am_push_s3_q  <= am_valid_s2_q;
    end
  end

  always @(posedge clk) begin
    if (am_valid_s2_q) begin
      am_err_s3_q <= am_err_s2_q;
      am_ctx_s3_q <= am_ctx_s2_q;
      am_double_s3_q <= am_double_s2;
      am_op_s3_q <= am_op_s2;
      am_size4_s3_q <= am_size4_s2;
      am_word_sel_s3_q <= am_word_sel_s2;
      am_half_s3_q <= am_half_s2;
      am_old_s3_q <= am_old_s2;
      am_opnd_s3_q <= am_opnd_s2;
      am_data_s3_q <= am_data_s2;
    end
  end

  // A job that came with an error fails whatever its beat held
  assign am_valid_s3_o = am_valid_s3_q;
  assign am_push_s3_o  = am_push_s3_q;
  assign am_fail_s3_o  = am_err_s3_q || am_double_s3_q;
  assign am_old_s3_o   = am_old_s3_q;
  assign am_ctx_s3_o   = am_ctx_s3_q;

  // Add and compare each chunk, with the sum for both carries in. A 4-byte value
  // sign-extended keeps its order in both the signed and the unsigned compare.
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      wire [CHUNK_W-1:0] am_old_chunk;
      wire [CHUNK_W-1:0] am_opnd_chunk;

      assign am_old_chunk = am_old_s3_q[chunk*CHUNK_W+:CHUNK_W];
      assign am_opnd_chunk = am_opnd_s3_q[chunk*CHUNK_W+:CHUNK_W];
      assign am_sum_s3[chunk*(CHUNK_W+1)+:CHUNK_W+1] = {1'b0, am_old_chunk} + {1'b0, am_opnd_chunk};
      assign am_sum_carry_s3[chunk*(CHUNK_W+1)+:CHUNK_W+1] = {1'b0, am_old_chunk} + {1'b0, am_opnd_chunk} +
          {{CHUNK_W{1'b0}}, 1'b1};
      assign am_less_s3[chunk] = (am_old_chunk < am_opnd_chunk);
      assign am_equal_s3[chunk] = (am_old_chunk == am_opnd_chunk);
    end
  endgenerate

  assign am_top_less_signed_s3 = ($signed(
      am_old_s3_q[AMO_DATA_W-CHUNK_W+:CHUNK_W]
  ) < $signed(
      am_opnd_s3_q[AMO_DATA_W-CHUNK_W+:CHUNK_W]
  ));
  assign am_logic_s3 = (am_op_s3_q == AMO_AND) ? (am_old_s3_q & am_opnd_s3_q) :
      ((am_op_s3_q == AMO_OR) ? (am_old_s3_q | am_opnd_s3_q) : (am_old_s3_q ^ am_opnd_s3_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      am_valid_s4_q <= 1'b0;
    end else begin
      am_valid_s4_q <= am_valid_s3_q;
    end
  end

  always @(posedge clk) begin
    if (am_valid_s3_q) begin
      am_fail_s4_q <= am_fail_s3_o;
      am_ctx_s4_q <= am_ctx_s3_q;
      am_op_s4_q <= am_op_s3_q;
      am_size4_s4_q <= am_size4_s3_q;
      am_word_sel_s4_q <= am_word_sel_s3_q;
      am_half_s4_q <= am_half_s3_q;
      am_old_s4_q <= am_old_s3_q;
      am_opnd_s4_q <= am_opnd_s3_q;
      am_sum_s4_q <= am_sum_s3;
      am_sum_carry_s4_q <= am_sum_carry_s3;
      am_less_s4_q <= am_less_s3;
      am_equal_s4_q <= am_equal_s3;
      am_top_less_signed_s4_q <= am_top_less_signed_s3;
      am_logic_s4_q <= am_logic_s3;
      am_data_s4_q <= am_data_s3_q;
    end
  end

  // Join the chunks, carries upward and the compare from the top chunk down
  assign am_signed_s4 = (am_op_s4_q == AMO_MIN) || (am_op_s4_q == AMO_MAX);

  always @* begin
    am_carry_s4 = 1'b0;
    am_less_s4  = 1'b0;
    for (index = 0; index < CHUNKS; index = index + 1) begin
      am_sum_s4[index*CHUNK_W+:CHUNK_W] = am_carry_s4 ?
          am_sum_carry_s4_q[index*(CHUNK_W+1)+:CHUNK_W] : am_sum_s4_q[index*(CHUNK_W+1)+:CHUNK_W];
      am_carry_s4 = am_carry_s4 ? am_sum_carry_s4_q[index*(CHUNK_W+1)+CHUNK_W] :
          am_sum_s4_q[index*(CHUNK_W+1)+CHUNK_W];
      am_less_s4 = ((am_signed_s4 && (index == CHUNKS - 1)) ? am_top_less_signed_s4_q : am_less_s4_q[index]) ||
          (am_equal_s4_q[index] && am_less_s4);
    end
  end

  // Pick the new value
  always @* begin
    case (am_op_s4_q)
      AMO_SWAP: am_new_s4 = am_opnd_s4_q;
      AMO_ADD: am_new_s4 = am_sum_s4;
      AMO_MIN, AMO_MINU: am_new_s4 = am_less_s4 ? am_old_s4_q : am_opnd_s4_q;
      AMO_MAX, AMO_MAXU: am_new_s4 = am_less_s4 ? am_opnd_s4_q : am_old_s4_q;
      default: am_new_s4 = am_logic_s4_q;
    endcase
  end

  // Merge the new bytes into their word and the word into the beat
  assign am_word_s4 = am_data_s4_q[am_word_sel_s4_q*AMO_DATA_W+:AMO_DATA_W];
  assign am_merged_s4 = !am_size4_s4_q ? am_new_s4 :
      (am_half_s4_q ? {am_new_s4[0+:HALF_W], am_word_s4[0+:HALF_W]} :
      {am_word_s4[HALF_W+:HALF_W], am_new_s4[0+:HALF_W]});

  always @* begin
    am_beat_s4 = am_data_s4_q;
    am_beat_s4[am_word_sel_s4_q*AMO_DATA_W+:AMO_DATA_W] = am_merged_s4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      am_valid_s5_q <= 1'b0;
    end else begin
      am_valid_s5_q <= am_valid_s4_q;
    end
  end

  always @(posedge clk) begin
    if (am_valid_s4_q) begin
      am_fail_s5_q <= am_fail_s4_q;
      am_ctx_s5_q <= am_ctx_s4_q;
      am_word_sel_s5_q <= am_word_sel_s4_q;
      am_merged_s5_q <= am_merged_s4;
      am_data_s5_q <= am_beat_s4;
    end
  end

  assign am_valid_s5_o = am_valid_s5_q;
  assign am_fail_s5_o  = am_fail_s5_q;
  assign am_ctx_s5_o   = am_ctx_s5_q;

endmodule
