// Hierarchical paths of the L1D RAM macro instances, the one place where the
// testbench names the inside of the design. Each path names a macro instance
// whose model has the ports clk, ce_in, we_in, addr_in and the array mem, as
// the models in rtl/ram do.
//
// LVL_RAS switches on the error protection ports (m_ras_irq, m_l2req_poison)
// and the RAM fault module.
//
// Data half side s (0: bytes 0 to 3, 1: bytes 4 to 7) of bank b holds half
// 2b+s of a line. Its 32 data bits are two 256 x 32 macros that share the 512
// bank words ({way, set}), and its 7 check bits are bits [6:0] of one
// 512 x 8 macro addressed by the bank word. Bit 7 of that macro is written 0.
//
//   LVL_RAM_DATA(b, s, m)   data macro m (0 or 1) of side s of bank b
//   LVL_RAM_DATA_MACRO(w)   which of the two data macros holds bank word w
//   LVL_RAM_DATA_ROW(w)     the row of bank word w in that macro
//   LVL_RAM_CHECK(b, s)     check-bit macro of side s of bank b, row w
//
// The 45-bit tag word of a way is split over two macros addressed by the set.
// The two load copies are one generate loop of the L1D and the third copy is
// an instance of its own, so they have macros of their own.
//
//   LVL_RAM_TAG_LOW(c, w)   load copy c (0 or 1): macro that holds word bits [LVL_RAM_TAG_LOW_W-1:0]
//   LVL_RAM_TAG_HIGH(c, w)  load copy c: macro that holds word bits up to bit 44 in its low bits
//   LVL_RAM_TAG3_LOW(w)     the same two macros of the third copy
//   LVL_RAM_TAG3_HIGH(w)
//   LVL_RAM_TAG_LOW_W       number of word bits in the low macro
//
// Arguments are constants (generate indices) when the macros are expanded.

`ifndef LVL_RAM_PATHS_SVH
`define LVL_RAM_PATHS_SVH

`define LVL_RAS

`define LVL_RAM_DCACHE tb.u_dut.u_dcache

`define LVL_RAM_DATA(b, s, m) `LVL_RAM_DCACHE.u_data.g_half[2*(b)+(s)].u_ram.g_256x32.g_row_macros[m].g_col_macros[0].u_macro
`define LVL_RAM_DATA_MACRO(w) ((w) >> 8)
`define LVL_RAM_DATA_ROW(w) ((w) & 8'hFF)
`define LVL_RAM_CHECK(b, s) `LVL_RAM_DCACHE.u_data.g_half[2*(b)+(s)].u_check.g_512x8.u_macro

`define LVL_RAM_TAG_LOW(c, w) `LVL_RAM_DCACHE.g_ld_tags[c].u_tags.g_way[w].u_ram.g_64x46.u_low
`define LVL_RAM_TAG_HIGH(c, w) `LVL_RAM_DCACHE.g_ld_tags[c].u_tags.g_way[w].u_ram.g_64x46.u_high
`define LVL_RAM_TAG3_LOW(w) `LVL_RAM_DCACHE.u_t3_tags.g_way[w].u_ram.g_64x46.u_low
`define LVL_RAM_TAG3_HIGH(w) `LVL_RAM_DCACHE.u_t3_tags.g_way[w].u_ram.g_64x46.u_high
`define LVL_RAM_TAG_LOW_W 21

`endif
