`timescale 1ps / 1ps

module lvl_ecc_code_test;
  import lvl_tb_pkg::*;

  // Columns H[i] of the data bits as the specification tabulates them
  localparam bit [6:0] COLUMNS[32] = '{
      7'h0B, 7'h0D, 7'h0E, 7'h13, 7'h15, 7'h16, 7'h19, 7'h1A,
      7'h1C, 7'h23, 7'h25, 7'h26, 7'h29, 7'h2A, 7'h2C, 7'h31,
      7'h32, 7'h34, 7'h45, 7'h46, 7'h49, 7'h4A, 7'h4C, 7'h51,
      7'h52, 7'h54, 7'h58, 7'h61, 7'h62, 7'h64, 7'h68, 7'h70
  };
  localparam int MASK_WEIGHTS[7] = '{13, 13, 14, 14, 14, 14, 14};

  int failures = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (ok) return;
    failures++;
    $error("%s", what);
  endfunction

  function automatic bit [38:0] flip(bit [38:0] word, int index);
    word[index] = ~word[index];
    return word;
  endfunction

  initial begin
    bit [31:0] data;
    bit [31:0] used;
    int flipped;
    ecc_class_e kind;
    bit seen[bit [6:0]];

    // COLUMNS
    for (int i = 0; i < 32; i++) begin
      check(ecc_column(i) == COLUMNS[i], $sformatf("data bit %0d: column %h from the masks, the table has %h",
                                                   i, ecc_column(i), COLUMNS[i]));
      check($countones(ecc_column(i)) == 3, $sformatf("data bit %0d: column %h is not of weight three", i,
                                                      ecc_column(i)));
      check(!(ecc_column(i) inside {7'h07, 7'h38, 7'h43}), $sformatf("data bit %0d: excluded column", i));
      if (i > 0) check(COLUMNS[i] > COLUMNS[i-1], $sformatf("column %0d not in increasing order", i));
    end
    for (int i = 0; i < 39; i++) begin
      check(!seen.exists(ecc_column(i)), $sformatf("bit %0d: column %h used twice", i, ecc_column(i)));
      seen[ecc_column(i)] = 1;
    end
    for (int j = 0; j < 7; j++)
      check($countones(ECC_MASK[j]) == MASK_WEIGHTS[j], $sformatf("mask %0d has %0d bits", j,
                                                                $countones(ECC_MASK[j])));

    // SINGLE AND DOUBLE FLIPS
    for (int round = 0; round < 64; round++) begin
      automatic bit [31:0] value = round < 2 ? {32{round[0]}} : 32'(rnd64());
      automatic bit [38:0] word = ecc_encode(value);
      kind = ecc_decode(word, data, flipped);
      check(kind == ECC_CLEAN && data == value, $sformatf("%h: clean word decodes as %s", value, kind.name()));
      for (int i = 0; i < 39; i++) begin
        kind = ecc_decode(flip(word, i), data, flipped);
        check(kind == ECC_CORRECTED && data == value && flipped == i,
              $sformatf("%h bit %0d: %s, data %h, bit %0d", value, i, kind.name(), data, flipped));
        for (int k = i + 1; k < 39; k++) begin
          automatic bit [6:0] syndrome = ecc_syndrome(flip(flip(word, i), k));
          kind = ecc_decode(flip(flip(word, i), k), data, flipped);
          check(kind == ECC_UNCORRECTABLE && syndrome != 0 && syndrome != ECC_POISON,
                $sformatf("%h bits %0d and %0d: %s with syndrome %h", value, i, k, kind.name(), syndrome));
        end
      end
    end

    // POISON
    // Any data gives syndrome 0x7F, one more flip gives weight 4 or 6, and a byte merged
    // into a poisoned half and written poisoned again stays poisoned.
    for (int round = 0; round < 256; round++) begin
      automatic bit [31:0] value = 32'(rnd64());
      automatic bit [38:0] word = ecc_poison(value);
      automatic bit [31:0] merged = value;
      check(ecc_syndrome(word) == ECC_POISON && ecc_decode(word, data, flipped) == ECC_POISONED,
            $sformatf("%h: poisoned word has syndrome %h", value, ecc_syndrome(word)));
      for (int i = 0; i < 39; i++) begin
        automatic bit [6:0] syndrome = ecc_syndrome(flip(word, i));
        check(($countones(syndrome) == 4 || $countones(syndrome) == 6) &&
              ecc_decode(flip(word, i), data, flipped) == ECC_UNCORRECTABLE,
              $sformatf("%h: poisoned word with bit %0d flipped has syndrome %h", value, i, syndrome));
      end
      merged[8*(round%4)+:8] = 8'(round);
      check(ecc_decode(ecc_poison(merged), data, flipped) == ECC_POISONED && data == merged,
            $sformatf("byte %h merged into %h", round, value));
    end

    // TAG PARITY
    for (int round = 0; round < 64; round++) begin
      automatic bit [43:0] tag = 44'(rnd64());
      automatic bit [44:0] word = tag_word(tag);
      check(^word == 0, $sformatf("tag %h: word %h has odd parity", tag, word));
      for (int i = 0; i < 45; i++) begin
        word[i] = ~word[i];
        check(^word == 1, $sformatf("tag %h bit %0d: flip not seen", tag, i));
        word[i] = ~word[i];
      end
    end

    $display("%0d checks of the data code and the tag parity, %0d failed", checks, failures);
    if (failures == 0) $display("TEST PASSED ecc_code");
    else $fatal(1, "TEST FAILED ecc_code");
    $finish;
  end

endmodule
