class mutant_tests;

  // S2 SIGN TABLES
  // Here the S2 bit alone sets the sign of a 3-bit LLR. A set bit backs H at full magnitude and a
  // clear bit weakly contradicts it, while S1 only trims the magnitude.
  static function automatic llr_tables_t s2_sign_tables();
    llr_tables_t tables;
    bit          hard;
    bit          soft1;
    bit          soft2;
    int          value;
    tables = bs_dec_model::default_tables();
    for (int page = 0; page < 4; page++) begin
      for (int index = 0; index < 8; index++) begin
        {hard, soft1, soft2} = 3'(index);
        value = soft2 ? LLR_MAX - 2 * int'(soft1) : -(1 + int'(soft1));
        tables[page].soft3[index] = llr_t'(hard ? -value : value);
      end
    end
    return tables;
  endfunction

  // 3-BIT READS THAT HANG ON S2
  // S2 is set exactly on the bits that H reads correctly, so every channel LLR points at the
  // codeword and the model decodes in one iteration. A mapper that loses S2 in 3-bit mode reads
  // every bit as weakly flipped and lands on the complement, which is also a codeword. Hard and
  // 2-bit frames follow with S2 scrambled in the slot, as those modes must not read it.
  static task automatic test_soft3_s2();
    tb_frame frame;
    tests::configure(1, 1'b1, s2_sign_tables());
    for (int i = 0; i < 8; i++) begin
      frame = tests::channel_frame("S2 sets the sign", READ_SOFT3, page_type_e'(i % 4), 20,
                                   (i < 4) ? 30000 : 100000);
      for (int c = 0; c < NUM_COLS; c++) frame.s2[c] = ~(frame.h[c] ^ frame.codeword[c]);
      frame.want_success  = 1'b1;
      frame.want_codeword = 1'b1;
      tests::submit(frame);
    end

    for (int i = 0; i < 4; i++) begin
      frame = tests::channel_frame("S2 not read", read_mode_e'(i % 2), page_type_e'(i), 20, 2000);
      tests::submit(frame);
    end
    tests::check_statistics();
  endtask

  // DISPATCH
  static task automatic run(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "soft3_s2": test_soft3_s2();
      default:    handled = 1'b0;
    endcase
  endtask

endclass
