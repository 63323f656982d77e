// AMO arithmetic for word and doubleword operands.
`include "lvl_defs.vh"

module lvl_amo_alu (
    input  wire [ `LVL_AMO_W-1:0] s_alu_func,
    input  wire [`LVL_SIZE_W-1:0] s_alu_size,
    input  wire [  `LVL_XLEN-1:0] s_alu_old,
    input  wire [  `LVL_XLEN-1:0] s_alu_opnd,
    output reg  [  `LVL_XLEN-1:0] m_alu_new
);

  // Word operands are sign-extended so one 64-bit datapath serves both sizes.
  wire                 word = s_alu_size != `LVL_SIZE_D;
  wire [`LVL_XLEN-1:0] old = word ? {{32{s_alu_old[31]}}, s_alu_old[31:0]} : s_alu_old;
  wire [`LVL_XLEN-1:0] opnd = word ? {{32{s_alu_opnd[31]}}, s_alu_opnd[31:0]} : s_alu_opnd;
  wire [`LVL_XLEN-1:0] sum = old + opnd;
  wire                 less_signed = $signed(old) < $signed(opnd);
  wire                 less_unsigned = word ? (old[31:0] < opnd[31:0]) : (old < opnd);

  reg  [`LVL_XLEN-1:0] result;
  always @(*) begin
    case (s_alu_func)
      `LVL_AMO_SWAP: result = opnd;
      `LVL_AMO_ADD:  result = sum;
      `LVL_AMO_XOR:  result = old ^ opnd;
      `LVL_AMO_AND:  result = old & opnd;
      `LVL_AMO_OR:   result = old | opnd;
      `LVL_AMO_MIN:  result = less_signed ? old : opnd;
      `LVL_AMO_MAX:  result = less_signed ? opnd : old;
      `LVL_AMO_MINU: result = less_unsigned ? old : opnd;
      `LVL_AMO_MAXU: result = less_unsigned ? opnd : old;
      default:       result = opnd;
    endcase
    m_alu_new = word ? {{32{result[31]}}, result[31:0]} : result;
  end

endmodule
