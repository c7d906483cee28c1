// Cover points of the whole block.
module bs_ldpc_top_cover (
    input logic clk,
    input logic rst_n,
    input logic flush_req,
    input logic beat
);

  meet_beat_in_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush_req && beat);

endmodule

bind bs_ldpc_top bs_ldpc_top_cover u_ldpc_top_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush_req(sense_flush_req),
    .beat     (s_sense_tvalid && s_sense_tready)
);
