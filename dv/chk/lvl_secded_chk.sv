module lvl_secded_chk (
    input logic [31:0] s_data,
    input logic [ 6:0] s_check,
    input logic        s_poison,
    input logic [ 6:0] m_check,
    input logic [31:0] m_data,
    input logic        m_single,
    input logic        m_uncorrectable,
    input logic        m_poisoned,
    input logic [ 6:0] m_syndrome
);

  // REFERENCE CODE
  // The columns of data bits 0 to 31, kept apart from the codec's own table.
  localparam logic [6:0] COLUMNS[32] = '{
      7'b0001011,
      7'b0001101,
      7'b0001110,
      7'b0010011,
      7'b0010101,
      7'b0010110,
      7'b0011001,
      7'b0011010,
      7'b0011100,
      7'b0100011,
      7'b0100101,
      7'b0100110,
      7'b0101001,
      7'b0101010,
      7'b0101100,
      7'b0110001,
      7'b0110010,
      7'b0110100,
      7'b1000101,
      7'b1000110,
      7'b1001001,
      7'b1001010,
      7'b1001100,
      7'b1010001,
      7'b1010010,
      7'b1010100,
      7'b1011000,
      7'b1100001,
      7'b1100010,
      7'b1100100,
      7'b1101000,
      7'b1110000
  };

  function automatic logic [6:0] encode(input logic [31:0] data);
    encode = '0;
    for (int j = 0; j < 32; j++) begin
      if (data[j]) encode ^= COLUMNS[j];
    end
  endfunction

  logic       known;
  logic [6:0] syndrome;
  logic       correctable;
  logic [6:0] corrected_check;

  always_comb begin
    known = !$isunknown({s_data, s_check, s_poison});
    syndrome = encode(s_data) ^ s_check;
    correctable = $onehot(syndrome);
    for (int j = 0; j < 32; j++) begin
      if (syndrome == COLUMNS[j]) correctable = 1'b1;
    end
    corrected_check = encode(m_data);
  end

  // The codec has no clock, so the checks run on every change of its inputs.
  // They see the sampled values, which are those that settled before the
  // change, so glitches inside one time step are never checked.
  default clocking cb @(s_data or s_check or s_poison);
  endclocking

  // ENCODER
  a_check :
  assert property (known |-> m_check == (encode(s_data) ^ {7{s_poison}}));

  // SYNDROME AND FLAGS
  a_syndrome :
  assert property (known |-> m_syndrome == syndrome);
  a_flags_exclusive :
  assert property (known |-> $onehot0({m_single, m_uncorrectable, m_poisoned}));
  a_single_when_correctable :
  assert property (known |-> m_single == correctable);
  a_uncorrectable :
  assert property (known |-> m_uncorrectable == (syndrome != 7'd0 && syndrome != 7'b1111111
                                                 && !correctable));
  a_poisoned :
  assert property (known |-> m_poisoned == (syndrome == 7'b1111111));
  a_single_odd :
  assert property (known && m_single |-> ^m_syndrome);

  // CORRECTED DATA
  a_clean_unchanged :
  assert property (known && syndrome == 7'd0 |-> m_data == s_data);
  a_uncorrectable_unchanged :
  assert property (known && m_uncorrectable |-> m_data == s_data);
  a_single_one_bit :
  assert property (known && m_single |-> $countones(
      {corrected_check ^ s_check, m_data ^ s_data}
  ) == 1);

endmodule

bind lvl_secded lvl_secded_chk u_secded_chk (.*);
