// Cross-unit rules of bs_ldpc_top: masked channel values and the clean-decode gate of the learner.
module bs_ldpc_top_checker
  import bs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               s3_valid,
    input logic               s3_first_touch,
    input logic               mask_used,
    input logic         [Z-1:0] mask,
    input app_t         [Z-1:0] value,

    input logic              dec_start_valid,
    input logic              dec_start_ready,
    input logic [SLOT_W-1:0] dec_start_slot,
    input logic              dec_done_valid,
    input logic [SLOT_W-1:0] dec_done_slot,
    input logic              dec_done_success,

    input logic              drain_cmd_valid,
    input logic              drain_cmd_ready,
    input logic [SLOT_W-1:0] drain_cmd_slot,
    input drain_op_e         drain_cmd_op,
    input logic              drain_done_valid,
    input logic [SLOT_W-1:0] drain_done_slot,
    input logic              drain_done_crc_ok,

    input logic              learn_start_valid,
    input logic              learn_start_ready,
    input logic [SLOT_W-1:0] learn_start_slot,
    input logic              learn_done_valid,

    input logic axi_awvalid,
    input logic axi_awready,
    input logic axi_wvalid,
    input logic axi_wready
);

  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !out_of_reset_q);

  // MASKED LANES
  // The channel value of a first touch enters the decoder in stage 3, so a masked lane must be
  // zero there whatever the tables hold.
  logic [Z-1:0] nonzero;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      nonzero[lane] = (value[lane] != '0);
    end
  end

  masked_lane_enters_zero :
  assert property (s3_valid && s3_first_touch && mask_used |-> (mask & nonzero) == '0)
  else $error("masked lanes %0d enter the decoder nonzero", $countones($sampled(mask & nonzero)));

  // CLEAN DECODE PER SLOT
  // A slot is clean when its last decode succeeded and the CRC check of that decode passed.
  logic [NUM_SLOTS-1:0] decode_ok_q;
  logic [NUM_SLOTS-1:0] crc_ok_q;
  drain_op_e drain_op_q [NUM_SLOTS];
  logic learn_running_q;
  logic [SLOT_W-1:0] learn_slot_q;
  logic learn_start;
  logic dram_write;

  assign learn_start = learn_start_valid && learn_start_ready;
  assign dram_write = (axi_awvalid && axi_awready) || (axi_wvalid && axi_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_ok_q <= '0;
      crc_ok_q <= '0;
      learn_running_q <= 1'b0;
      learn_slot_q <= '0;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        drain_op_q[index] <= DRAIN_CRC_CHECK;
      end
    end else begin
      if (dec_start_valid && dec_start_ready) begin
        decode_ok_q[dec_start_slot] <= 1'b0;
        crc_ok_q[dec_start_slot] <= 1'b0;
      end
      if (dec_done_valid) begin
        decode_ok_q[dec_done_slot] <= dec_done_success;
      end
      if (drain_cmd_valid && drain_cmd_ready) begin
        drain_op_q[drain_cmd_slot] <= drain_cmd_op;
      end
      if (drain_done_valid && (drain_op_q[drain_done_slot] == DRAIN_CRC_CHECK)) begin
        crc_ok_q[drain_done_slot] <= drain_done_crc_ok;
      end
      if (learn_start) begin
        learn_running_q <= 1'b1;
        learn_slot_q <= learn_start_slot;
      end else if (learn_done_valid) begin
        learn_running_q <= 1'b0;
      end
    end
  end

  learner_starts_on_clean_decode :
  assert property (learn_start |-> decode_ok_q[learn_start_slot] && crc_ok_q[learn_start_slot])
  else $error("learner started for slot %0d without a clean decode", learn_start_slot);

  entry_written_for_clean_decode :
  assert property (dram_write |->
      learn_running_q && decode_ok_q[learn_slot_q] && crc_ok_q[learn_slot_q])
  else $error("defect entry written outside a learner run on a clean decode");

endmodule
