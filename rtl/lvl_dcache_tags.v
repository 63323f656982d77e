// One L1D tag copy, built from one array of tag words per way.
`include "lvl_defs.vh"

module lvl_dcache_tags (
    input                                  clk,
    input                                  rd_en,
    input  [               `LVL_SET_W-1:0] rd_set,
    input                                  wr_en,
    input  [               `LVL_SET_W-1:0] wr_set,
    input  [               `LVL_WAY_W-1:0] wr_way,
    input  [          `LVL_TAG_WORD_W-1:0] wr_word,
    output [`LVL_WAYS*`LVL_TAG_WORD_W-1:0] rd_words
);

  localparam COPY_BITS = `LVL_WAYS * `LVL_SETS * `LVL_TAG_WORD_W;

  // A fill writes only its own way, so no read of the set is needed first,
  // and the other ways can still be read in the write cycle.
  genvar way;
  generate
    for (way = 0; way < `LVL_WAYS; way = way + 1) begin : g_way
      wire way_write = wr_en && (wr_way == way);

      lvl_ram_sp #(
          .DEPTH     (`LVL_SETS),
          .WIDTH     (`LVL_TAG_WORD_W),
          .ARRAY_BITS(COPY_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (way_write || rd_en),
          .we   (way_write),
          .addr (way_write ? wr_set : rd_set),
          .wdata(wr_word),
          .rdata(rd_words[way*`LVL_TAG_WORD_W+:`LVL_TAG_WORD_W])
      );
    end
  endgenerate

endmodule
