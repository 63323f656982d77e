// Part masks of an access that may cross an 8-byte word, and the load merge.
`include "lvl_defs.vh"

module lvl_misalign (
    // ACCESS IN THE ISSUE STAGE
    input  wire [            2:0] s_req_offset,    // VA[2:0]
    input  wire [`LVL_SIZE_W-1:0] s_req_size,
    output wire [`LVL_MASK_W-1:0] m_req_mask_lo,   // bytes of part 0
    output wire [`LVL_MASK_W-1:0] m_req_mask_hi,   // bytes of part 1
    output wire                   m_req_cross,
    output wire                   m_req_unaligned,

    // LOAD VALUE FROM ONE OR TWO WORDS
    input  wire [            2:0] s_mrg_offset,
    input  wire [`LVL_SIZE_W-1:0] s_mrg_size,
    input  wire                   s_mrg_unsigned,
    input  wire [  `LVL_XLEN-1:0] s_mrg_lo,
    input  wire [  `LVL_XLEN-1:0] s_mrg_hi,
    output reg  [  `LVL_XLEN-1:0] m_mrg_data
);

  // BYTE MASKS
  reg [`LVL_MASK_W-1:0] size_mask;
  reg [2:0] align_mask;
  always @(*) begin
    case (s_req_size)
      `LVL_SIZE_B: begin
        size_mask  = 8'h01;
        align_mask = 3'd0;
      end
      `LVL_SIZE_H: begin
        size_mask  = 8'h03;
        align_mask = 3'd1;
      end
      `LVL_SIZE_W32: begin
        size_mask  = 8'h0f;
        align_mask = 3'd3;
      end
      default: begin
        size_mask  = 8'hff;
        align_mask = 3'd7;
      end
    endcase
  end

  wire [2*`LVL_MASK_W-1:0] span = {{`LVL_MASK_W{1'b0}}, size_mask} << s_req_offset;

  assign m_req_mask_lo   = span[`LVL_MASK_W-1:0];
  assign m_req_mask_hi   = span[2*`LVL_MASK_W-1:`LVL_MASK_W];
  assign m_req_cross     = |m_req_mask_hi;
  assign m_req_unaligned = |(s_req_offset & align_mask);

  // BYTE SHIFT
  wire [2*`LVL_XLEN-1:0] pair_word = {s_mrg_hi, s_mrg_lo};
  reg [`LVL_XLEN-1:0] raw;
  integer b;
  always @(*) begin
    for (b = 0; b < `LVL_MASK_W; b = b + 1) begin
      raw[b*8+:8] = pair_word[(b+{29'd0, s_mrg_offset})*8+:8];
    end
  end

  // EXTEND
  always @(*) begin
    case (s_mrg_size)
      `LVL_SIZE_B:   m_mrg_data = {{56{~s_mrg_unsigned & raw[7]}}, raw[7:0]};
      `LVL_SIZE_H:   m_mrg_data = {{48{~s_mrg_unsigned & raw[15]}}, raw[15:0]};
      `LVL_SIZE_W32: m_mrg_data = {{32{~s_mrg_unsigned & raw[31]}}, raw[31:0]};
      default:       m_mrg_data = raw;
    endcase
  end

endmodule
