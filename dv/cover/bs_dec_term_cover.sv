// Cover points of the decoder's termination: early, and at the limit with and without success.
module bs_dec_term_cover (
    input logic clk,
    input logic rst_n,
    input logic finish,
    input logic success,
    input logic limit,
    input logic early_term
);

  term_early :
  cover property (@(posedge clk) disable iff (!rst_n) finish && early_term && success && !limit);
  term_limit_success :
  cover property (@(posedge clk) disable iff (!rst_n) finish && limit && success);
  term_limit_failure :
  cover property (@(posedge clk) disable iff (!rst_n) finish && limit && !success);

endmodule

bind bs_dec_term bs_dec_term_cover u_dec_term_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .finish    (finish),
    .success   (success),
    .limit     (b4_pass.limit),
    .early_term(early_term)
);
