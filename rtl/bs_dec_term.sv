// Early termination, X write gating and the frame result.
module bs_dec_term
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       early_term,
    input  logic                       b4_valid,
    input  logic                       b4_last,
    input  pass_info_t                 b4_pass,
    input  logic                       flip_edge,
    input  logic                       parity_nonzero,
    output logic                       x_allowed,
    // FRAME END
    output logic                       end_valid,        // to the issue stage, one cycle
    output logic                       end_tag,
    output logic                       done_valid,
    output logic         [SLOT_W-1:0]  done_slot,
    output logic                       done_success,
    output logic         [ITER_W-1:0]  done_iterations,
    output logic       [NUM_STATS-1:0] stat_event
);

  localparam int unsigned WINDOW = NUM_LAYERS;
  localparam int unsigned RUN_W = $clog2(WINDOW + 1);

  logic              flip_pass_q;
  logic [ RUN_W-1:0] run_q;
  logic              ended_q;
  logic              evaluate;
  logic              counted;
  logic              finish;
  logic              success;
  logic              pass_flip;
  logic              pass_ok;
  logic [ RUN_W-1:0] run_base;
  logic              ended_base;
  logic [ RUN_W-1:0] run_next;
  logic              result_valid_q;
  logic [SLOT_W-1:0] result_slot_q;
  logic              result_success_q;
  logic [ITER_W-1:0] result_iterations_q;

  // PASS EVALUATION
  // A pass is judged when its last write-back leaves, after every flip of its edges is known.
  // Passes of a frame issued after its ending pass are ignored.
  assign pass_flip  = flip_pass_q || flip_edge;
  assign pass_ok    = !parity_nonzero && !pass_flip;
  assign evaluate   = b4_valid && b4_last;
  assign run_base   = b4_pass.first ? '0 : run_q;
  assign ended_base = b4_pass.first ? 1'b0 : ended_q;
  assign counted    = evaluate && !ended_base;

  always_comb begin
    if (!pass_ok) begin
      run_next = '0;
    end else if (32'(run_base) == WINDOW) begin
      run_next = run_base;
    end else begin
      run_next = run_base + 1'b1;
    end
  end

  assign success = 32'(run_next) == WINDOW;
  assign finish  = counted && (b4_pass.limit || (early_term && success));

  // Writes of later passes stay out of X once the frame has ended. The first pass of a frame
  // always writes, because the flag still belongs to the frame before it.
  assign x_allowed = b4_pass.first || !ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_pass_q <= 1'b0;
      run_q       <= '0;
      ended_q     <= 1'b0;
    end else begin
      if (b4_valid) begin
        flip_pass_q <= !b4_last && pass_flip;
      end
      if (evaluate) begin
        run_q   <= counted ? run_next : run_q;
        ended_q <= ended_base || finish;
      end
    end
  end

  // RESULT
  // The result leaves two cycles after the last X write of the frame.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid      <= 1'b0;
      result_valid_q <= 1'b0;
      done_valid     <= 1'b0;
    end else begin
      end_valid      <= finish;
      result_valid_q <= finish;
      done_valid     <= result_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      end_tag             <= b4_pass.tag;
      result_slot_q       <= b4_pass.slot;
      result_success_q    <= success;
      result_iterations_q <= b4_pass.iterations;
    end
    done_slot       <= result_slot_q;
    done_success    <= result_success_q;
    done_iterations <= result_iterations_q;
  end

  // STATISTICS
  // Iterations are counted as their first pass is judged for the frame, so once idle the count
  // equals the sum of the reported iteration counts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_event <= '0;
    end else begin
      stat_event                    <= '0;
      stat_event[STAT_ITERATIONS]   <= counted && b4_pass.iteration_start;
      stat_event[STAT_DECODES]      <= result_valid_q;
      stat_event[STAT_DECODE_FAILS] <= result_valid_q && !result_success_q;
    end
  end

endmodule
