// SECDED encoder and decoder of one 32-bit half, a (39,32) Hsiao code.
module lvl_secded (
    input  wire [31:0] s_data,           // data to encode, or data as read
    input  wire [ 6:0] s_check,          // check bits as read
    input  wire        s_poison,         // encode the poison pattern
    output wire [ 6:0] m_check,
    output wire [31:0] m_data,           // read data with a single error corrected
    output wire        m_single,
    output wire        m_uncorrectable,
    output wire        m_poisoned,
    output wire [ 6:0] m_syndrome
);

  // DATA COLUMNS
  // The codeword is {check, data}. Check bit i has the weight-1 column with
  // bit i set. The data bits take 32 of the 35 weight-3 columns, leaving out
  // 0000111, 0011001 and 1100010, so check bits 0 and 1 cover 13 data bits
  // and the others 14.
  localparam [6:0] COLUMN_0 = 7'b0001011;
  localparam [6:0] COLUMN_1 = 7'b0010011;
  localparam [6:0] COLUMN_2 = 7'b0100011;
  localparam [6:0] COLUMN_3 = 7'b1000011;
  localparam [6:0] COLUMN_4 = 7'b0001101;
  localparam [6:0] COLUMN_5 = 7'b0010101;
  localparam [6:0] COLUMN_6 = 7'b0100101;
  localparam [6:0] COLUMN_7 = 7'b1000101;
  localparam [6:0] COLUMN_8 = 7'b0101001;
  localparam [6:0] COLUMN_9 = 7'b1001001;
  localparam [6:0] COLUMN_10 = 7'b0110001;
  localparam [6:0] COLUMN_11 = 7'b1010001;
  localparam [6:0] COLUMN_12 = 7'b1100001;
  localparam [6:0] COLUMN_13 = 7'b0001110;
  localparam [6:0] COLUMN_14 = 7'b0010110;
  localparam [6:0] COLUMN_15 = 7'b0100110;
  localparam [6:0] COLUMN_16 = 7'b1000110;
  localparam [6:0] COLUMN_17 = 7'b0011010;
  localparam [6:0] COLUMN_18 = 7'b0101010;
  localparam [6:0] COLUMN_19 = 7'b1001010;
  localparam [6:0] COLUMN_20 = 7'b0110010;
  localparam [6:0] COLUMN_21 = 7'b1010010;
  localparam [6:0] COLUMN_22 = 7'b0011100;
  localparam [6:0] COLUMN_23 = 7'b0101100;
  localparam [6:0] COLUMN_24 = 7'b1001100;
  localparam [6:0] COLUMN_25 = 7'b0110100;
  localparam [6:0] COLUMN_26 = 7'b1010100;
  localparam [6:0] COLUMN_27 = 7'b1100100;
  localparam [6:0] COLUMN_28 = 7'b0111000;
  localparam [6:0] COLUMN_29 = 7'b1011000;
  localparam [6:0] COLUMN_30 = 7'b1101000;
  localparam [6:0] COLUMN_31 = 7'b1110000;

  localparam [32*7-1:0] COLUMNS = {
    COLUMN_31,
    COLUMN_30,
    COLUMN_29,
    COLUMN_28,
    COLUMN_27,
    COLUMN_26,
    COLUMN_25,
    COLUMN_24,
    COLUMN_23,
    COLUMN_22,
    COLUMN_21,
    COLUMN_20,
    COLUMN_19,
    COLUMN_18,
    COLUMN_17,
    COLUMN_16,
    COLUMN_15,
    COLUMN_14,
    COLUMN_13,
    COLUMN_12,
    COLUMN_11,
    COLUMN_10,
    COLUMN_9,
    COLUMN_8,
    COLUMN_7,
    COLUMN_6,
    COLUMN_5,
    COLUMN_4,
    COLUMN_3,
    COLUMN_2,
    COLUMN_1,
    COLUMN_0
  };

  localparam [6:0] POISON_SYNDROME = 7'b1111111;

  // PARITY TREES
  // The writer's check bits and the reader's syndrome share one tree per row.
  wire [6:0] parity;

  genvar row, col;
  generate
    for (row = 0; row < 7; row = row + 1) begin : g_row
      wire [31:0] covered;
      for (col = 0; col < 32; col = col + 1) begin : g_col
        assign covered[col] = s_data[col] & COLUMNS[col*7+row];
      end
      assign parity[row] = ^covered;
    end
  endgenerate

  // ENCODE
  assign m_check = parity ^ {7{s_poison}};

  // DECODE
  wire [ 6:0] syndrome = parity ^ s_check;
  wire [31:0] data_error;
  wire [ 6:0] check_error;

  generate
    for (col = 0; col < 32; col = col + 1) begin : g_data_match
      assign data_error[col] = syndrome == COLUMNS[col*7+:7];
    end
    for (row = 0; row < 7; row = row + 1) begin : g_check_match
      assign check_error[row] = syndrome == (7'd1 << row);
    end
  endgenerate

  // A poisoned word is also uncorrectable, and m_poisoned tells it apart.
  assign m_data = s_data ^ data_error;
  assign m_single = |{data_error, check_error};
  assign m_uncorrectable = (|syndrome) & ~m_single;
  assign m_poisoned = syndrome == POISON_SYNDROME;
  assign m_syndrome = syndrome;

endmodule
