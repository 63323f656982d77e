// Software-visible control, status and performance registers.
`include "lvl_defs.vh"

module lvl_csr #(
    parameter THREADS = 4,
    parameter MSHR_ENTRIES = 16
) (
    input wire clk,
    input wire rst,

    // register port
    input  wire                       s_csr_valid,
    input  wire                       s_csr_write,
    // Registers are 64-bit aligned and no register is wider than the PA, so
    // the byte offset and the top write bits are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LVL_CSR_ADDR_W-1:0] s_csr_addr,
    input  wire [               63:0] s_csr_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_csr_ready,
    output reg                        m_csr_rvalid,
    output reg  [               63:0] m_csr_rdata,

    // control
    output wire [2*`LVL_PA_W-1:0] m_csr_mmio_base,
    output wire [2*`LVL_PA_W-1:0] m_csr_mmio_mask,
    output wire [            1:0] m_csr_mmio_en,
    output wire [           15:0] m_csr_share_thresh,
    output wire [           31:0] m_csr_mdp_interval,
    output wire                   m_csr_mmio_write,

    // prefetch control
    output wire [THREADS*`LVL_PF_CTRL_W-1:0] m_csr_pf_ctrl,
    output wire [               THREADS-1:0] m_csr_pf_clear,
    output wire [         `LVL_PF_RSV_W-1:0] m_csr_pf_reserve,

    // status
    input wire [  THREADS-1:0] s_active,
    input wire [          2:0] s_alloc_sq_parts,
    input wire [THREADS*8-1:0] s_share_cap,
    input wire [THREADS*8-1:0] s_alloc_lq_count,

    // store errors
    input  wire [THREADS-1:0] s_st_err_set,
    output wire [THREADS-1:0] m_st_error,

    // performance events, counts per cycle
    input wire [        1:0] s_perf_loads,
    input wire [        1:0] s_perf_stores,
    input wire [        1:0] s_perf_replays,
    input wire [THREADS-1:0] s_perf_squashes,
    input wire               s_perf_fills,
    input wire               s_perf_probes,
    input wire               s_perf_pf_gets,
    input wire [        2:0] s_perf_pf_useful,

    // L1D ERROR EVENTS
    input  wire                       s_rev_valid,
    input  wire [    `LVL_KIND_W-1:0] s_rev_kind,
    input  wire [  `LVL_READER_W-1:0] s_rev_reader,
    input  wire [     `LVL_SET_W-1:0] s_rev_set,
    input  wire [     `LVL_WAY_W-1:0] s_rev_way,
    input  wire [`LVL_HALF_IDX_W-1:0] s_rev_half,
    input  wire [    `LVL_SYND_W-1:0] s_rev_syndrome,
    input  wire [`LVL_TAG_COPIES-1:0] s_rev_copies,
    input  wire [     `LVL_KINDS-1:0] s_rev_kinds,
    input  wire                       s_rev_overflow,
    input  wire [  `LVL_EVENTS_W-1:0] s_rev_ce_count,
    input  wire [  `LVL_EVENTS_W-1:0] s_rev_ue_count,
    output wire [                1:0] m_ras_irq,

    // ERROR INJECTION
    output wire                          m_inj_armed,
    output wire                          m_inj_tag,
    output wire [   `LVL_HALF_IDX_W-1:0] m_inj_half,
    output wire [`LVL_INJECT_COPY_W-1:0] m_inj_copy,
    output wire [   `LVL_TAG_WORD_W-1:0] m_inj_mask,
    input  wire                          s_inj_taken
);

  localparam PA_W = `LVL_PA_W;
  localparam ADDR_W = `LVL_CSR_ADDR_W;
  localparam [31:0] BLOCK_ID = 32'h4C56_4C53;  // "LVLS"
  localparam integer THREADS_N = THREADS;

  // REGISTER MAP
  localparam [ADDR_W-1:0] REG_ID = 8'h00;
  localparam [ADDR_W-1:0] REG_STATUS = 8'h08;
  localparam [ADDR_W-1:0] REG_MMIO0_BASE = 8'h10;
  localparam [ADDR_W-1:0] REG_MMIO0_MASK = 8'h18;
  localparam [ADDR_W-1:0] REG_MMIO1_BASE = 8'h20;
  localparam [ADDR_W-1:0] REG_MMIO1_MASK = 8'h28;
  localparam [ADDR_W-1:0] REG_SHARE_THRESH = 8'h30;
  localparam [ADDR_W-1:0] REG_MDP_INTERVAL = 8'h38;
  localparam [ADDR_W-1:0] REG_ST_ERROR = 8'h40;
  localparam [ADDR_W-1:0] REG_LQ_CAP = 8'h48;
  localparam [ADDR_W-1:0] REG_LQ_COUNT = 8'h50;
  localparam [ADDR_W-1:0] REG_PF_CTRL = 8'h58;
  localparam [ADDR_W-1:0] REG_PERF_LOADS = 8'h80;
  localparam [ADDR_W-1:0] REG_PERF_STORES = 8'h88;
  localparam [ADDR_W-1:0] REG_PERF_REPLAYS = 8'h90;
  localparam [ADDR_W-1:0] REG_PERF_SQUASHES = 8'h98;
  localparam [ADDR_W-1:0] REG_PERF_FILLS = 8'hA0;
  localparam [ADDR_W-1:0] REG_PERF_PROBES = 8'hA8;
  localparam [ADDR_W-1:0] REG_PERF_PF_GETS = 8'hB0;
  localparam [ADDR_W-1:0] REG_PERF_PF_USEFUL = 8'hB8;

  // RESET VALUES
  localparam [15:0] SHARE_THRESH_RESET = 16'd256;
  localparam [31:0] MDP_INTERVAL_RESET = `LVL_MDP_CLEAR_DEFAULT;
  localparam CTRL_W = `LVL_PF_CTRL_W;
  localparam DIST_W = `LVL_PF_DIST_W;
  localparam RSV_W = `LVL_PF_RSV_W;
  localparam [DIST_W-1:0] DIST_RESET = 4'd8;
  localparam integer RSV_RESET_N = MSHR_ENTRIES / 4;
  localparam integer RSV_MAX_N = MSHR_ENTRIES - 1;
  localparam [RSV_W-1:0] RSV_RESET = RSV_RESET_N[RSV_W-1:0];
  localparam [RSV_W-1:0] RSV_MAX = RSV_MAX_N[RSV_W-1:0];
  localparam [CTRL_W-1:0] PF_CTRL_RESET = {DIST_RESET, {(CTRL_W - DIST_W) {1'b0}}};

  reg [PA_W-1:0] mmio0_base_reg;
  reg [PA_W-1:0] mmio0_mask_reg;
  reg [PA_W-1:0] mmio1_base_reg;
  reg [PA_W-1:0] mmio1_mask_reg;
  reg [15:0] share_thresh_reg;
  reg [31:0] mdp_interval_reg;
  reg [THREADS-1:0] st_error_reg;
  reg [63:0] perf_loads_reg;
  reg [63:0] perf_stores_reg;
  reg [63:0] perf_replays_reg;
  reg [63:0] perf_squashes_reg;
  reg [63:0] perf_fills_reg;
  reg [63:0] perf_probes_reg;
  reg [63:0] perf_pf_gets_reg;
  reg [63:0] perf_pf_useful_reg;
  reg [THREADS*CTRL_W-1:0] pf_ctrl_reg;
  reg [RSV_W-1:0] pf_reserve_reg;
  reg [THREADS-1:0] pf_clear_reg;
  reg mmio_write_reg;

  // ACCESS DECODE
  // The port takes an access in every cycle out of reset.
  wire [ADDR_W-1:0] addr = {s_csr_addr[ADDR_W-1:3], 3'b000};
  wire taken = s_csr_valid & ~rst;
  wire write = taken & s_csr_write;
  wire read = taken & ~s_csr_write;

  assign m_csr_ready = ~rst;

  // PERFORMANCE EVENTS
  // Events are registered before they are counted, because several of them
  // settle late in the cycle in the units that raise them. A count reaches
  // its register one cycle after the event.
  reg [1:0] loads_reg;
  reg [1:0] stores_reg;
  reg [1:0] replays_reg;
  reg [THREADS-1:0] squashes_reg;
  reg fills_reg;
  reg probes_reg;
  reg pf_gets_reg;
  reg [2:0] pf_useful_reg;
  reg [2:0] squash_events;
  integer t;

  always @(posedge clk) begin
    if (rst) begin
      loads_reg <= 2'b00;
      stores_reg <= 2'b00;
      replays_reg <= 2'b00;
      squashes_reg <= {THREADS{1'b0}};
      fills_reg <= 1'b0;
      probes_reg <= 1'b0;
      pf_gets_reg <= 1'b0;
      pf_useful_reg <= 3'd0;
    end else begin
      loads_reg <= s_perf_loads;
      stores_reg <= s_perf_stores;
      replays_reg <= s_perf_replays;
      squashes_reg <= s_perf_squashes;
      fills_reg <= s_perf_fills;
      probes_reg <= s_perf_probes;
      pf_gets_reg <= s_perf_pf_gets;
      pf_useful_reg <= s_perf_pf_useful;
    end
  end

  always @(*) begin
    squash_events = 3'd0;
    for (t = 0; t < THREADS; t = t + 1) squash_events = squash_events + {2'd0, squashes_reg[t]};
  end

  // READ DATA
  reg [63:0] read_data;

  always @(*) begin
    read_data = 64'd0;
    case (addr)
      REG_ID: begin
        read_data[31:0]  = BLOCK_ID;
        read_data[35:32] = THREADS_N[3:0];
      end
      REG_STATUS: begin
        read_data[THREADS-1:0] = s_active;
        read_data[6:4] = s_alloc_sq_parts;
      end
      REG_MMIO0_BASE: read_data[PA_W-1:0] = mmio0_base_reg;
      REG_MMIO0_MASK: read_data[PA_W-1:0] = mmio0_mask_reg;
      REG_MMIO1_BASE: read_data[PA_W-1:0] = mmio1_base_reg;
      REG_MMIO1_MASK: read_data[PA_W-1:0] = mmio1_mask_reg;
      REG_SHARE_THRESH: read_data[15:0] = share_thresh_reg;
      REG_MDP_INTERVAL: read_data[31:0] = mdp_interval_reg;
      REG_ST_ERROR: read_data[THREADS-1:0] = st_error_reg;
      REG_LQ_CAP: read_data[THREADS*8-1:0] = s_share_cap;
      REG_LQ_COUNT: read_data[THREADS*8-1:0] = s_alloc_lq_count;
      REG_PF_CTRL: begin
        read_data[THREADS*CTRL_W-1:0] = pf_ctrl_reg;
        read_data[`LVL_PF_RSV_LSB+:RSV_W] = pf_reserve_reg;
      end
      REG_PERF_LOADS: read_data = perf_loads_reg;
      REG_PERF_STORES: read_data = perf_stores_reg;
      REG_PERF_REPLAYS: read_data = perf_replays_reg;
      REG_PERF_SQUASHES: read_data = perf_squashes_reg;
      REG_PERF_FILLS: read_data = perf_fills_reg;
      REG_PERF_PROBES: read_data = perf_probes_reg;
      REG_PERF_PF_GETS: read_data = perf_pf_gets_reg;
      REG_PERF_PF_USEFUL: read_data = perf_pf_useful_reg;
      default: read_data = 64'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      m_csr_rvalid <= 1'b0;
      m_csr_rdata  <= 64'd0;
    end else begin
      m_csr_rvalid <= read;
      if (read) m_csr_rdata <= read_data;
    end
  end

  // WRITES
  // A store error set in the cycle of a clearing write stays set.
  always @(posedge clk) begin
    if (rst) begin
      mmio0_base_reg <= {PA_W{1'b0}};
      mmio0_mask_reg <= {PA_W{1'b0}};
      mmio1_base_reg <= {PA_W{1'b0}};
      mmio1_mask_reg <= {PA_W{1'b0}};
      share_thresh_reg <= SHARE_THRESH_RESET;
      mdp_interval_reg <= MDP_INTERVAL_RESET;
      st_error_reg <= {THREADS{1'b0}};
    end else begin
      if (write && addr == REG_MMIO0_BASE) mmio0_base_reg <= s_csr_wdata[PA_W-1:0];
      if (write && addr == REG_MMIO0_MASK) mmio0_mask_reg <= s_csr_wdata[PA_W-1:0];
      if (write && addr == REG_MMIO1_BASE) mmio1_base_reg <= s_csr_wdata[PA_W-1:0];
      if (write && addr == REG_MMIO1_MASK) mmio1_mask_reg <= s_csr_wdata[PA_W-1:0];
      if (write && addr == REG_SHARE_THRESH) share_thresh_reg <= s_csr_wdata[15:0];
      if (write && addr == REG_MDP_INTERVAL) mdp_interval_reg <= s_csr_wdata[31:0];
      st_error_reg <= (st_error_reg & ~((write && addr == REG_ST_ERROR) ? s_csr_wdata[THREADS-1:0] : {THREADS{1'b0}}))
          | s_st_err_set;
    end
  end

  // PREFETCH CONTROL
  // A distance of 0 is stored as 1 and a reserve above the last MSHR as the
  // last MSHR. A thread's clear follows a write that changes its byte, in the
  // cycle in which the new byte shows, and so does the MMIO write pulse.
  reg [THREADS*CTRL_W-1:0] pf_ctrl_write;
  reg [RSV_W-1:0] pf_reserve_write;
  reg [DIST_W-1:0] dist_write;
  wire pf_ctrl_taken = write && addr == REG_PF_CTRL;
  wire mmio_taken = write && (addr == REG_MMIO0_BASE || addr == REG_MMIO0_MASK ||
                              addr == REG_MMIO1_BASE || addr == REG_MMIO1_MASK);

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      dist_write = s_csr_wdata[t*CTRL_W+`LVL_PF_DIST_LSB+:DIST_W];
      if (dist_write == {DIST_W{1'b0}}) dist_write = {{(DIST_W - 1) {1'b0}}, 1'b1};
      pf_ctrl_write[t*CTRL_W+:CTRL_W] = {
        dist_write,
        2'b00,
        s_csr_wdata[t*CTRL_W+`LVL_PF_NEXT_BIT],
        s_csr_wdata[t*CTRL_W+`LVL_PF_STRIDE_BIT]
      };
    end
    pf_reserve_write = s_csr_wdata[`LVL_PF_RSV_LSB+:RSV_W];
    if ({{(32 - RSV_W) {1'b0}}, pf_reserve_write} > RSV_MAX_N) pf_reserve_write = RSV_MAX;
  end

  always @(posedge clk) begin
    if (rst) begin
      pf_ctrl_reg <= {THREADS{PF_CTRL_RESET}};
      pf_reserve_reg <= RSV_RESET;
      pf_clear_reg <= {THREADS{1'b0}};
      mmio_write_reg <= 1'b0;
    end else begin
      for (t = 0; t < THREADS; t = t + 1) begin
        pf_clear_reg[t] <= pf_ctrl_taken && pf_ctrl_write[t*CTRL_W+:CTRL_W] != pf_ctrl_reg[t*CTRL_W+:CTRL_W];
      end
      if (pf_ctrl_taken) begin
        pf_ctrl_reg <= pf_ctrl_write;
        pf_reserve_reg <= pf_reserve_write;
      end
      mmio_write_reg <= mmio_taken;
    end
  end

  // COUNTERS
  always @(posedge clk) begin
    if (rst) begin
      perf_loads_reg <= 64'd0;
      perf_stores_reg <= 64'd0;
      perf_replays_reg <= 64'd0;
      perf_squashes_reg <= 64'd0;
      perf_fills_reg <= 64'd0;
      perf_probes_reg <= 64'd0;
      perf_pf_gets_reg <= 64'd0;
      perf_pf_useful_reg <= 64'd0;
    end else begin
      perf_loads_reg <= perf_loads_reg + {63'd0, loads_reg[0]} + {63'd0, loads_reg[1]};
      perf_stores_reg <= perf_stores_reg + {63'd0, stores_reg[0]} + {63'd0, stores_reg[1]};
      perf_replays_reg <= perf_replays_reg + {63'd0, replays_reg[0]} + {63'd0, replays_reg[1]};
      perf_squashes_reg <= perf_squashes_reg + {61'd0, squash_events};
      perf_fills_reg <= perf_fills_reg + {63'd0, fills_reg};
      perf_probes_reg <= perf_probes_reg + {63'd0, probes_reg};
      perf_pf_gets_reg <= perf_pf_gets_reg + {63'd0, pf_gets_reg};
      perf_pf_useful_reg <= perf_pf_useful_reg + {61'd0, pf_useful_reg};
    end
  end

  assign m_csr_mmio_base = {mmio1_base_reg, mmio0_base_reg};
  assign m_csr_mmio_mask = {mmio1_mask_reg, mmio0_mask_reg};
  assign m_csr_mmio_en = {|mmio1_mask_reg, |mmio0_mask_reg};
  assign m_csr_share_thresh = share_thresh_reg;
  assign m_csr_mdp_interval = mdp_interval_reg;
  assign m_csr_mmio_write = mmio_write_reg;
  assign m_csr_pf_ctrl = pf_ctrl_reg;
  assign m_csr_pf_clear = pf_clear_reg;
  assign m_csr_pf_reserve = pf_reserve_reg;
  assign m_st_error = st_error_reg;

  // L1D ERROR REGISTERS
  // RAS_STATUS, RAS_CTRL, RAS_INJECT and the error counters read as zero
  // until they are built, so no interrupt is raised and nothing is armed.
  assign m_ras_irq = 2'b00;
  assign m_inj_armed = 1'b0;
  assign m_inj_tag = 1'b0;
  assign m_inj_half = {`LVL_HALF_IDX_W{1'b0}};
  assign m_inj_copy = {`LVL_INJECT_COPY_W{1'b0}};
  assign m_inj_mask = {`LVL_TAG_WORD_W{1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_error_inputs = ^{
    s_rev_valid,
    s_rev_kind,
    s_rev_reader,
    s_rev_set,
    s_rev_way,
    s_rev_half,
    s_rev_syndrome,
    s_rev_copies,
    s_rev_kinds,
    s_rev_overflow,
    s_rev_ce_count,
    s_rev_ue_count,
    s_inj_taken
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
