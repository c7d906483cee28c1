// Cover points of the job scheduler: retry steps, their outcomes and jobs that meet.
module bs_job_scheduler_cover
  import bs_pkg::*;
  import bs_defect_pkg::*;
  import bs_sched_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input slot_t         slot             [NUM_SLOTS],
    input logic          rx_done_valid,
    input logic [SLOT_W-1:0] rx_done_slot,
    input status_e       rx_done_status,
    input logic          rx_done_erased,
    input logic          dec_done_valid,
    input logic [SLOT_W-1:0] dec_done_slot,
    input logic          dec_done_success,
    input logic          drain_done_valid,
    input logic [SLOT_W-1:0] drain_done_slot,
    input logic          drain_done_crc_ok,
    input logic          result_valid,
    input tid_t          result_tid,
    input mask_outcome_e result_outcome,
    input logic [NUM_SLOTS-1:0] gen_skip
);

  // STEP OUTCOMES
  slot_t rx_slot;
  slot_t dec_slot;
  slot_t drain_slot;
  slot_t result_slot;
  logic  read_error;
  logic  uncorrectable;
  logic  crc_done;

  assign rx_slot = slot[rx_done_slot];
  assign dec_slot = slot[dec_done_slot];
  assign drain_slot = slot[drain_done_slot];
  assign result_slot = slot[result_tid.slot];
  assign read_error = rx_done_valid && rx_done_status != STATUS_OK;
  assign uncorrectable = dec_done_valid && !dec_done_success;
  assign crc_done = drain_done_valid && drain_slot.state == SLOT_DRAINING &&
      drain_slot.drain_op == DRAIN_CRC_CHECK;

  hard_read_error:
  cover property (@(posedge clk) disable iff (!rst_n) read_error && rx_slot.step == STEP_HARD);
  hard_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_done_valid && rx_done_status == STATUS_OK && rx_done_erased && rx_slot.first_read);
  hard_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable && dec_slot.step == STEP_HARD);
  hard_crc_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && !drain_done_crc_ok && drain_slot.step == STEP_HARD);
  hard_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && drain_done_crc_ok && drain_slot.step == STEP_HARD);

  soft2_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && rx_slot.step == STEP_SOFT2);
  soft2_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable && dec_slot.step == STEP_SOFT2);
  soft2_crc_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && !drain_done_crc_ok && drain_slot.step == STEP_SOFT2);
  soft2_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && drain_done_crc_ok && drain_slot.step == STEP_SOFT2);

  soft3_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && rx_slot.step == STEP_SOFT3);
  soft3_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable && dec_slot.step == STEP_SOFT3);
  soft3_crc_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && !drain_done_crc_ok && drain_slot.step == STEP_SOFT3);
  soft3_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && drain_done_crc_ok && drain_slot.step == STEP_SOFT3);

  // A mask step that starts the job reads its planes first, so it can see a read error.
  mask_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && rx_slot.step == STEP_MASK);
  mask_none :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_slot.live && result_slot.gen == result_tid.gen &&
      result_slot.step == STEP_MASK && result_outcome == MASK_NONE);
  mask_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_slot.live && result_slot.gen == result_tid.gen &&
      result_slot.step == STEP_MASK && result_outcome == MASK_BAD);
  mask_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable && dec_slot.step == STEP_MASK);
  mask_crc_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && !drain_done_crc_ok && drain_slot.step == STEP_MASK);
  mask_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      crc_done && drain_done_crc_ok && drain_slot.step == STEP_MASK);

  // A request passes over a generation whose packet is still owed.
  generation_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) gen_skip != '0);

  // JOBS THAT MEET
  logic same_codeword;
  logic same_tag;
  logic learn_same_codeword;

  function automatic logic learning(slot_state_e state);
    return state == SLOT_LEARN_WAIT || state == SLOT_LEARNING;
  endfunction

  always_comb begin
    same_codeword = 1'b0;
    same_tag = 1'b0;
    learn_same_codeword = 1'b0;
    for (int first = 0; first < NUM_SLOTS; first++) begin
      for (int second = first + 1; second < NUM_SLOTS; second++) begin
        if (slot[first].state != SLOT_FREE && slot[second].state != SLOT_FREE) begin
          same_codeword = same_codeword || slot[first].job.key == slot[second].job.key;
          same_tag = same_tag || slot[first].job.tag == slot[second].job.tag;
        end
        if (learning(slot[first].state) && learning(slot[second].state)) begin
          learn_same_codeword = learn_same_codeword || slot[first].job.key == slot[second].job.key;
        end
      end
    end
  end

  meet_same_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) same_codeword);
  meet_same_tag :
  cover property (@(posedge clk) disable iff (!rst_n) same_tag);
  meet_learn_same_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) learn_same_codeword);

  // The 3-bit decode passed, so the job no longer waits for the result it gets.
  logic passed;

  assign passed = result_slot.state inside {SLOT_DRAIN_WAIT, SLOT_DRAINING, SLOT_LEARN_WAIT,
      SLOT_LEARNING, SLOT_COMPLETE};

  meet_mask_bad_after_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_outcome == MASK_BAD && result_slot.live &&
      result_slot.gen == result_tid.gen && result_slot.step == STEP_SOFT3 && passed);

endmodule

bind bs_job_scheduler bs_job_scheduler_cover u_job_scheduler_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot             (slot_q),
    .rx_done_valid    (rx.done_valid),
    .rx_done_slot     (rx.done_slot),
    .rx_done_status   (rx.done_status),
    .rx_done_erased   (rx.done_erased),
    .dec_done_valid   (dec.done_valid),
    .dec_done_slot    (dec.done_slot),
    .dec_done_success (dec.done_success),
    .drain_done_valid (drain.done_valid),
    .drain_done_slot  (drain.done_slot),
    .drain_done_crc_ok(drain.done_crc_ok),
    .result_valid     (defect.result_valid),
    .result_tid       (defect.result_tid),
    .result_outcome   (defect.result_outcome),
    .gen_skip         (gen_skip)
);
