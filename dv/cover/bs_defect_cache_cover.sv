// Cover points of the defect-map cache: lookup outcomes, full resources and lookups that meet.
module bs_defect_tags_cover
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = NUM_SLOTS + 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  stage_valid,
    input logic                                  stage_stale,
    input logic                                  is_prefetch,
    input logic                                  start,
    input logic                                  allocate,
    input logic                                  park,
    input logic                                  park_write,
    input logic                                  fill_hit,
    input logic                                  line_hit,
    input logic                                  rebuild_hit,
    input logic [LINE_W-1:0]                     hit_line,
    input logic [CACHE_WAYS-1:0]                 way_pinned,
    input logic [NUM_MSHRS-1:0]                  mshr_valid,
    input logic [NUM_MSHRS-1:0]                  addr_match,
    input logic                                  fill_done,
    input logic                                  fill_done_bad,
    input logic [MSHR_W-1:0]                     fill_done_mshr,
    input logic                                  fill_rebuild,
    input logic                                  rebuild_held,    // the held line is a rebuild line
    input logic                                  commit_done,
    input logic                                  commit_error,
    input logic                                  hold,
    input logic [LINE_W-1:0]                     hold_line,
    input logic                                  committing,
    input logic                                  commit_busy,
    input logic [NUM_CLIENTS-1:0]                join_valid,
    input logic [NUM_CLIENTS-1:0]                join_write,
    input logic [NUM_CLIENTS-1:0]                join_ready,
    input logic [NUM_CLIENTS-1:0][MSHR_W-1:0]    join_mshr
);

  logic lookup;
  logic held_line;
  logic shared_fill;

  assign lookup = stage_valid && !stage_stale && !is_prefetch;
  assign held_line = hold && hit_line == hold_line;

  always_comb begin
    shared_fill = 1'b0;
    for (int first = 0; first < NUM_CLIENTS; first++) begin
      for (int second = first + 1; second < NUM_CLIENTS; second++) begin
        if (join_valid[first] && join_valid[second] && !join_write[first] && !join_write[second] &&
            !join_ready[first] && !join_ready[second] && join_mshr[first] == join_mshr[second]) begin
          shared_fill = 1'b1;
        end
      end
    end
  end

  // LOOKUP OUTCOMES
  lookup_hit :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && start);
  lookup_miss :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && allocate);
  lookup_join_fill :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && park && fill_hit);
  lookup_join_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && park_write);
  lookup_bad_entry :
  cover property (@(posedge clk) disable iff (!rst_n) fill_done && fill_done_bad);
  lookup_stale :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid && stage_stale);

  // FULL RESOURCES
  mshr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &mshr_valid);
  set_all_pinned :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid && &way_pinned);

  // LOOKUPS THAT MEET
  meet_two_lookups_one_fill :
  cover property (@(posedge clk) disable iff (!rst_n) shared_fill);
  meet_prefetch_in_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_valid && is_prefetch && fill_hit && !line_hit);
  meet_prefetch_in_write_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_valid && is_prefetch && line_hit && committing && held_line);
  meet_lookup_at_fill_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && fill_done && !fill_done_bad && addr_match[fill_done_mshr] && line_hit);
  meet_lookup_held_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && line_hit && held_line && !committing && start);
  meet_reset_outstanding :
  cover property (@(posedge clk) !rst_n && ($past(rst_n) && (|mshr_valid || commit_busy)));

  // REBUILD
  rebuild_line :
  cover property (@(posedge clk) disable iff (!rst_n) fill_rebuild);
  rebuild_lookup_waits :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && park_write && rebuild_hit);
  rebuild_prefetch_hit :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid && is_prefetch && rebuild_hit);
  rebuild_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && commit_error && rebuild_held);
  meet_lookup_at_rebuild_end :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && fill_rebuild && rebuild_hit);

endmodule

// Cover points of the cache's DRAM port.
module bs_defect_cache_cover
  import bs_defect_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       rvalid,
    input logic       rready,
    input logic [1:0] rresp,
    input logic       bvalid,
    input logic       bready,
    input logic [1:0] bresp
);

  axi_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp != AXI_RESP_OKAY);
  axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp != AXI_RESP_OKAY);

endmodule

// Cover points of the mask expander.
module bs_mask_expander_cover (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic stale,
    input logic header_load,
    input logic header_valid,
    input logic key_match
);

  expander_stale_drop :
  cover property (@(posedge clk) disable iff (!rst_n) busy && stale);

  // The entry at the key's address holds another key's header.
  meet_shared_address :
  cover property (@(posedge clk) disable iff (!rst_n) header_load && header_valid && !key_match);

endmodule

bind bs_defect_tags bs_defect_tags_cover u_defect_tags_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .stage_valid   (stage_valid_q),
    .stage_stale   (stage_stale),
    .is_prefetch   (is_prefetch),
    .start         (start),
    .allocate      (allocate),
    .park          (park),
    .park_write    (park_write),
    .fill_hit      (fill_hit),
    .line_hit      (line_hit),
    .rebuild_hit   (rebuild_hit),
    .hit_line      (hit_line),
    .way_pinned    (way_pinned),
    .mshr_valid    (mshr_valid_q),
    .addr_match    (addr_match),
    .fill_done     (fill_done),
    .fill_done_bad (fill_done_bad),
    .fill_done_mshr(fill_done_mshr),
    .fill_rebuild  (fill_rebuild),
    .rebuild_held  (hold_q && line_state_view[hold_line_q] == LINE_REBUILD),
    .commit_done   (commit_done),
    .commit_error  (commit_error),
    .hold          (hold_q),
    .hold_line     (hold_line_q),
    .committing    (committing),
    .commit_busy   (commit_busy),
    .join_valid    (join_q),
    .join_write    (join_write_q),
    .join_ready    (join_ready_q),
    .join_mshr     (join_mshr_q)
);

bind bs_defect_cache bs_defect_cache_cover u_defect_cache_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .rresp (axi.rresp),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .bresp (axi.bresp)
);

bind bs_mask_expander bs_mask_expander_cover u_mask_expander_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (state_q != ST_IDLE),
    .stale       (stale_q),
    .header_load (state_q == ST_LOAD && read_valid && received_q == '0),
    .header_valid(header.valid),
    .key_match   (header.key == key_q)
);
