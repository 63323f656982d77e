// SECDED encoder and decoder of one 32-bit half, a (39,32) Hsiao code.
`include "lvl_defs.vh"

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

  // CODE ROWS
  // Check bit j covers the data bits of mask j, so data bit i has the column
  // made of bit i of every mask.
  localparam [32*7-1:0] ROWS = {
    `LVL_ECC_MASK6,
    `LVL_ECC_MASK5,
    `LVL_ECC_MASK4,
    `LVL_ECC_MASK3,
    `LVL_ECC_MASK2,
    `LVL_ECC_MASK1,
    `LVL_ECC_MASK0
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
        assign covered[col] = s_data[col] & ROWS[row*32+col];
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
      wire [6:0] column;
      for (row = 0; row < 7; row = row + 1) begin : g_bit
        assign column[row] = ROWS[row*32+col];
      end
      assign data_error[col] = syndrome == column;
    end
    for (row = 0; row < 7; row = row + 1) begin : g_check_match
      assign check_error[row] = syndrome == (7'd1 << row);
    end
  endgenerate

  // UNCORRECTABLE never includes poisoned
  assign m_data = s_data ^ data_error;
  assign m_single = |{data_error, check_error};
  assign m_poisoned = syndrome == POISON_SYNDROME;
  assign m_uncorrectable = (|syndrome) & ~m_single & ~m_poisoned;
  assign m_syndrome = syndrome;

endmodule
