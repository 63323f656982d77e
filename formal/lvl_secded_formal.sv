// Formal harness of the SECDED codec: one and two flipped bits of any word, clean or poisoned.
module lvl_secded_formal (
    input logic [31:0] data,
    input logic        poison,
    input logic [ 5:0] first,   // bit of the codeword flipped first
    input logic [ 5:0] second   // bit flipped on top of it
);

  localparam WORD_W = 39;

  // STORED WORD AND ITS FLIPS
  logic [ 6:0] check;
  logic [38:0] word;
  logic [38:0] one_flip;
  logic [38:0] two_flips;

  lvl_secded u_encode (
      .s_data         (data),
      .s_check        (7'd0),
      .s_poison       (poison),
      .m_check        (check),
      .m_data         (),
      .m_single       (),
      .m_uncorrectable(),
      .m_poisoned     (),
      .m_syndrome     ()
  );

  assign word = {check, data};
  assign one_flip = word ^ (39'd1 << first);
  assign two_flips = one_flip ^ (39'd1 << second);

  // DECODERS
  logic [31:0] word_data, one_data, two_data;
  logic word_single, one_single, two_single;
  logic word_uncorrectable, one_uncorrectable, two_uncorrectable;
  logic word_poisoned, one_poisoned, two_poisoned;
  logic [6:0] word_syndrome;

  lvl_secded u_word (
      .s_data         (word[31:0]),
      .s_check        (word[38:32]),
      .s_poison       (1'b0),
      .m_check        (),
      .m_data         (word_data),
      .m_single       (word_single),
      .m_uncorrectable(word_uncorrectable),
      .m_poisoned     (word_poisoned),
      .m_syndrome     (word_syndrome)
  );

  lvl_secded u_one (
      .s_data         (one_flip[31:0]),
      .s_check        (one_flip[38:32]),
      .s_poison       (1'b0),
      .m_check        (),
      .m_data         (one_data),
      .m_single       (one_single),
      .m_uncorrectable(one_uncorrectable),
      .m_poisoned     (one_poisoned),
      .m_syndrome     ()
  );

  lvl_secded u_two (
      .s_data         (two_flips[31:0]),
      .s_check        (two_flips[38:32]),
      .s_poison       (1'b0),
      .m_check        (),
      .m_data         (two_data),
      .m_single       (two_single),
      .m_uncorrectable(two_uncorrectable),
      .m_poisoned     (two_poisoned),
      .m_syndrome     ()
  );

  // PROPERTIES
  always_comb begin
    assume (first < WORD_W);
    assume (second < WORD_W);
    assume (first != second);

    if (!poison) begin
      a_clean : assert (word_syndrome == 7'd0 && word_data == data
                        && !word_single && !word_uncorrectable && !word_poisoned);
      a_single_corrected : assert (one_single && one_data == data
                                   && !one_uncorrectable && !one_poisoned);
      a_double_detected : assert (two_uncorrectable && !two_single && !two_poisoned
                                  && two_data == two_flips[31:0]);
    end else begin
      a_poisoned : assert (word_poisoned && word_syndrome == 7'b1111111 && !word_uncorrectable
                           && !word_single && word_data == data);
      a_poisoned_flip : assert (one_uncorrectable && !one_poisoned && !one_single
                                && one_data == one_flip[31:0]);
    end
  end

  // REACHED CASES
  always_comb begin
    c_data_bit : cover (!poison && first < 32 && one_single && one_data == data);
    c_check_bit : cover (!poison && first >= 32 && one_single && one_data == data);
    c_double : cover (!poison && two_uncorrectable);
    c_poisoned : cover (word_poisoned);
    c_poisoned_flip : cover (poison && one_uncorrectable);
  end

endmodule
