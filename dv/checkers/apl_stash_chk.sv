// Stash offer checker

module apl_stash_chk #(
    parameter integer STASH_EN = 1
) (
    clk,
    rst_n,
    tp_start_valid,
    tp_start,
    rspo_valid_o,
    rspo_flit_o,
    snp_valid_o,
    snp_flit_o,
    dato_valid_o,
    dato_flit_o,
    rspi_valid_i,
    rspi_flit_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // Offer phases of a tracker, as seen at the ports
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_ARMED,
    PH_COMPED,
    PH_OFFERED,
    PH_ACCEPTED
  } phase_t;

  input logic clk;
  input logic rst_n;
  input logic tp_start_valid;
  input logic [START_W-1:0] tp_start;
  input logic rspo_valid_o;
  input logic [RSPO_FLIT_W-1:0] rspo_flit_o;
  input logic snp_valid_o;
  input logic [SNP_FLIT_W-1:0] snp_flit_o;
  input logic dato_valid_o;
  input logic [DATO_FLIT_W-1:0] dato_flit_o;
  input logic rspi_valid_i;
  input logic [RSPI_FLIT_W-1:0] rspi_flit_i;

  // Decode the events
  logic arm;
  logic [TRK_W-1:0] arm_trk;
  logic comp;
  logic [TRK_W-1:0] comp_trk;
  logic offer;
  logic [TRK_W-1:0] offer_trk;
  logic [HART_W-1:0] offer_hart;
  logic answer;
  logic accept;
  logic ack;
  logic [TRK_W-1:0] rspi_trk;
  logic [HART_W-1:0] rspi_hart;
  logic data;
  logic [TRK_W-1:0] data_trk;

  assign arm = tp_start_valid && tp_start[STF_MODE_LSB+:STM_W] == STM_ACTIVE &&
      tp_start[STF_OP_LSB+:REQ_OP_W] == REQ_STASH && !tp_start[STF_ERR_LSB];
  assign arm_trk = tp_start[STF_TRK_LSB+:TRK_W];
  assign comp = rspo_valid_o && rspo_flit_o[RSPOF_OP_LSB+:RSPO_OP_W] == RSPO_COMP;
  assign comp_trk = rspo_flit_o[RSPOF_TRK_LSB+:TRK_W];
  assign offer = snp_valid_o && snp_flit_o[SNPF_OP_LSB+:SNP_OP_W] == SNP_STASH_OFFER;
  assign offer_trk = snp_flit_o[SNPF_TRK_LSB+:TRK_W];
  assign offer_hart = snp_flit_o[SNPF_HART_LSB+:HART_W];
  assign rspi_trk = rspi_flit_i[RSPIF_TRK_LSB+:TRK_W];
  assign rspi_hart = rspi_flit_i[RSPIF_HART_LSB+:HART_W];
  assign answer = rspi_valid_i && (rspi_flit_i[RSPIF_OP_LSB+:RSPI_OP_W] == RSPI_STASH_ACCEPT ||
      rspi_flit_i[RSPIF_OP_LSB+:RSPI_OP_W] == RSPI_STASH_DECLINE);
  assign accept = rspi_flit_i[RSPIF_OP_LSB+:RSPI_OP_W] == RSPI_STASH_ACCEPT;
  assign ack = rspi_valid_i && rspi_flit_i[RSPIF_OP_LSB+:RSPI_OP_W] == RSPI_COMP_ACK;
  assign data = dato_valid_o;
  assign data_trk = dato_flit_o[DATOF_TRK_LSB+:TRK_W];

  generate
    if (STASH_EN == 0) begin : g_off

      a_no_offer :
      assert property (@(posedge clk) disable iff (!rst_n) !offer)
      else $error("StashOffer sent without the stash engine");

    end else begin : g_on

      phase_t phase[NUM_TRK];
      logic [HART_W-1:0] producer[NUM_TRK];
      logic [TXN_W-1:0] txn[NUM_TRK];
      logic [HART_W-1:0] target[NUM_TRK];
      logic [LINE_W-1:0] line[NUM_TRK];
      logic comp_own;
      logic answer_due;

      // Only the target's answer to an offer that is out counts. Others are dropped by the
      // slice, so they leave the phase as it is.
      assign answer_due = answer && int'(rspi_trk) < NUM_TRK && phase[rspi_trk] == PH_OFFERED &&
          rspi_hart == target[rspi_trk];

      assign comp_own = comp && int'(comp_trk) < NUM_TRK &&
          rspo_flit_o[RSPOF_HART_LSB+:HART_W] == producer[comp_trk] &&
          rspo_flit_o[RSPOF_TXN_LSB+:TXN_W] == txn[comp_trk];

      // Follow each tracker's offer from its start to its end
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int trk = 0; trk < NUM_TRK; trk++) begin
            phase[trk] <= PH_IDLE;
          end
        end else begin
          if (arm && int'(arm_trk) < NUM_TRK) begin
            phase[arm_trk] <= PH_ARMED;
            producer[arm_trk] <= tp_start[STF_HART_LSB+:HART_W];
            txn[arm_trk] <= tp_start[STF_TXN_LSB+:TXN_W];
            target[arm_trk] <= tp_start[STF_TARGET_LSB+:HART_W];
            line[arm_trk] <= tp_start[STF_LINE_LSB+:LINE_W];
          end
          if (comp_own && phase[comp_trk] == PH_ARMED) begin
            phase[comp_trk] <= PH_COMPED;
          end
          if (offer && int'(offer_trk) < NUM_TRK) begin
            phase[offer_trk] <= PH_OFFERED;
          end
          if (answer_due) begin
            phase[rspi_trk] <= accept ? PH_ACCEPTED : PH_IDLE;
          end
          if (ack && int'(rspi_trk) < NUM_TRK && phase[rspi_trk] == PH_ACCEPTED &&
              rspi_hart == target[rspi_trk]) begin
            phase[rspi_trk] <= PH_IDLE;
          end
        end
      end

      // A stash starts only on a tracker with no offer in progress
      a_arm_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          arm |-> int'(arm_trk) < NUM_TRK && phase[arm_trk] == PH_IDLE)
      else $error("stash on tracker %0d while its last offer is in progress", arm_trk);

      // One offer per stash, after the producer's Comp, to the target with the line
      a_offer_after_comp :
      assert property (@(posedge clk) disable iff (!rst_n)
          offer |-> int'(offer_trk) < NUM_TRK && phase[offer_trk] == PH_COMPED)
      else $error("StashOffer of tracker %0d before its Comp or repeated", offer_trk);
      a_offer_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          offer |-> offer_hart == target[offer_trk] &&
          snp_flit_o[SNPF_LINE_LSB+:LINE_W] == line[offer_trk])
      else $error("StashOffer of tracker %0d names the wrong hart or line", offer_trk);
      a_comp_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          comp_own |-> phase[comp_trk] != PH_COMPED && phase[comp_trk] != PH_OFFERED)
      else $error("second Comp for the stash of tracker %0d", comp_trk);

      // No CompData for an offer before its accept, and then S to the target with txn 0
      a_data_after_accept :
      assert property (@(posedge clk) disable iff (!rst_n)
          data && int'(data_trk) < NUM_TRK && phase[data_trk] != PH_IDLE |->
          phase[data_trk] == PH_ACCEPTED &&
          dato_flit_o[DATOF_HART_LSB+:HART_W] == target[data_trk] &&
          dato_flit_o[DATOF_TXN_LSB+:TXN_W] == {TXN_W{1'b0}} &&
          dato_flit_o[DATOF_GRANT_LSB+:GRANT_W] == GRANT_S)
      else $error("CompData of tracker %0d while its stash offer is not accepted", data_trk);

    end
  endgenerate

endmodule
