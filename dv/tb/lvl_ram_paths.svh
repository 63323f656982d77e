// Hierarchical paths of the L1D RAM macro instances, the one place where the
// testbench names the inside of the design. Each path names a macro instance
// whose model has the ports clk, ce_in, we_in, addr_in and the array mem, as
// the models in rtl/ram do.
//
// LVL_RAS switches on the error protection ports (m_ras_irq, m_l2req_poison)
// and the RAM fault module. It stays undefined until lvl_top has those ports
// and the paths below name real instances.
//
// Data half side s (0: bytes 0 to 3, 1: bytes 4 to 7) of bank b holds half
// 2b+s of a line. Its 32 data bits are two 256 x 32 macros that share the 512
// bank words ({way, set}), and its 7 check bits are bits [6:0] of one
// 512 x 8 macro addressed by the bank word.
//
//   LVL_RAM_DATA(b, s, m)   data macro m (0 or 1) of side s of bank b
//   LVL_RAM_DATA_MACRO(w)   which of the two data macros holds bank word w
//   LVL_RAM_DATA_ROW(w)     the row of bank word w in that macro
//   LVL_RAM_CHECK(b, s)     check-bit macro of side s of bank b, row w
//
// The 45-bit tag word of way w in tag copy c (0 load copy 0, 1 load copy 1,
// 2 third copy) is split over two macros addressed by the set.
//
//   LVL_RAM_TAG_LOW(c, w)   macro that holds word bits [LVL_RAM_TAG_LOW_W-1:0] in its low bits
//   LVL_RAM_TAG_HIGH(c, w)  macro that holds the remaining bits up to bit 44 in its low bits
//   LVL_RAM_TAG_LOW_W       number of word bits in the low macro
//
// Arguments are constants (generate indices) when the macros are expanded.

`ifndef LVL_RAM_PATHS_SVH
`define LVL_RAM_PATHS_SVH

// `define LVL_RAS

`define LVL_RAM_DCACHE tb.u_dut.u_dcache

`define LVL_RAM_DATA(b, s, m) `LVL_RAM_DCACHE.g_bank[b].g_side[s].u_data.g_macro[m].u_ram
`define LVL_RAM_DATA_MACRO(w) ((w) >> 8)
`define LVL_RAM_DATA_ROW(w) ((w) & 8'hFF)
`define LVL_RAM_CHECK(b, s) `LVL_RAM_DCACHE.g_bank[b].g_side[s].u_check.u_ram

`define LVL_RAM_TAG_LOW(c, w) `LVL_RAM_DCACHE.g_copy[c].g_way[w].u_tag_low.u_ram
`define LVL_RAM_TAG_HIGH(c, w) `LVL_RAM_DCACHE.g_copy[c].g_way[w].u_tag_high.u_ram
`define LVL_RAM_TAG_LOW_W 21

`endif
