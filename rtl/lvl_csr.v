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
  localparam [ADDR_W-1:0] REG_RAS_STATUS = `LVL_REG_RAS_STATUS;
  localparam [ADDR_W-1:0] REG_RAS_CTRL = `LVL_REG_RAS_CTRL;
  localparam [ADDR_W-1:0] REG_RAS_INJECT = `LVL_REG_RAS_INJECT;
  localparam [ADDR_W-1:0] REG_RAS_CE_COUNT = `LVL_REG_RAS_CE_COUNT;
  localparam [ADDR_W-1:0] REG_RAS_UE_COUNT = `LVL_REG_RAS_UE_COUNT;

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

  // error registers
  localparam KINDS = `LVL_KINDS;
  localparam COUNT_W = `LVL_RAS_COUNT_W;
  localparam EVENTS_W = `LVL_EVENTS_W;
  localparam BIT_W = `LVL_INJECT_BIT_W;
  localparam TAG_WORD_W = `LVL_TAG_WORD_W;
  localparam [BIT_W-1:0] CODE_BITS = `LVL_CODE_W;
  localparam [BIT_W-1:0] TAG_BITS = `LVL_TAG_WORD_W;
  localparam [KINDS-1:0] CTRL_RESET = `LVL_CTRL_RESET;
  reg ras_valid_reg;
  reg ras_overflow_reg;
  reg [KINDS-1:0] ras_pending_reg;
  reg [`LVL_KIND_W-1:0] ras_kind_reg;
  reg [`LVL_READER_W-1:0] ras_reader_reg;
  reg [`LVL_SET_W-1:0] ras_set_reg;
  reg [`LVL_WAY_W-1:0] ras_way_reg;
  reg [`LVL_HALF_IDX_W-1:0] ras_half_reg;
  reg [`LVL_SYND_W-1:0] ras_syndrome_reg;
  reg [`LVL_TAG_COPIES-1:0] ras_copies_reg;
  reg [KINDS-2:0] ras_enable_reg;
  wire [KINDS-1:0] ras_enable;
  reg [1:0] ras_irq_reg;
  reg [COUNT_W-1:0] ras_ce_count_reg;
  reg [COUNT_W-1:0] ras_ue_count_reg;
  reg inj_armed_reg;
  reg inj_tag_reg;
  reg [`LVL_HALF_IDX_W-1:0] inj_half_reg;
  reg [`LVL_INJECT_COPY_W-1:0] inj_copy_reg;
  reg [BIT_W-1:0] inj_bit0_reg;
  reg [BIT_W-1:0] inj_bit1_reg;
  reg inj_two_reg;
  reg [TAG_WORD_W-1:0] inj_mask_reg;
  reg [63:0] ras_status;
  reg [63:0] ras_inject;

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
      REG_RAS_STATUS: read_data = ras_status;
      REG_RAS_CTRL: read_data[KINDS-1:0] = ras_enable;
      REG_RAS_INJECT: read_data = ras_inject;
      REG_RAS_CE_COUNT: read_data[COUNT_W-1:0] = ras_ce_count_reg;
      REG_RAS_UE_COUNT: read_data[COUNT_W-1:0] = ras_ue_count_reg;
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
  // A write and the events of the cycle in which it takes effect meet in one
  // update: the write clears first and the events are applied after it.
  wire status_write = write && addr == REG_RAS_STATUS;
  wire ctrl_write = write && addr == REG_RAS_CTRL;
  wire inject_write = write && addr == REG_RAS_INJECT;
  wire ce_write = write && addr == REG_RAS_CE_COUNT;
  wire ue_write = write && addr == REG_RAS_UE_COUNT;

  wire [KINDS-1:0] pending_clear = status_write ? s_csr_wdata[`LVL_STATUS_PENDING_LSB+:KINDS] : {KINDS{1'b0}};
  wire valid_kept = ras_valid_reg && !(status_write && s_csr_wdata[`LVL_STATUS_VALID]);
  wire overflow_kept = ras_overflow_reg && !(status_write && s_csr_wdata[`LVL_STATUS_OVERFLOW]);
  wire [KINDS-1:0] pending_next = (ras_pending_reg & ~pending_clear) | (s_rev_valid ? s_rev_kinds : {KINDS{1'b0}});
  wire record = s_rev_valid && !valid_kept;

  always @(posedge clk) begin
    if (rst) begin
      ras_valid_reg <= 1'b0;
      ras_overflow_reg <= 1'b0;
      ras_pending_reg <= {KINDS{1'b0}};
      ras_kind_reg <= `LVL_KIND_CORRECTED;
      ras_reader_reg <= `LVL_READER_LOAD0;
      ras_set_reg <= {`LVL_SET_W{1'b0}};
      ras_way_reg <= {`LVL_WAY_W{1'b0}};
      ras_half_reg <= {`LVL_HALF_IDX_W{1'b0}};
      ras_syndrome_reg <= {`LVL_SYND_W{1'b0}};
      ras_copies_reg <= {`LVL_TAG_COPIES{1'b0}};
    end else begin
      ras_valid_reg <= valid_kept || s_rev_valid;
      ras_overflow_reg <= overflow_kept || (s_rev_valid && (valid_kept || s_rev_overflow));
      ras_pending_reg <= pending_next;
      if (record) begin
        ras_kind_reg <= s_rev_kind;
        ras_reader_reg <= s_rev_reader;
        ras_set_reg <= s_rev_set;
        ras_way_reg <= s_rev_way;
        ras_half_reg <= s_rev_half;
        ras_syndrome_reg <= s_rev_syndrome;
        ras_copies_reg <= s_rev_copies;
      end
    end
  end

  always @(*) begin
    ras_status = 64'd0;
    ras_status[`LVL_STATUS_VALID] = ras_valid_reg;
    ras_status[`LVL_STATUS_OVERFLOW] = ras_overflow_reg;
    ras_status[`LVL_STATUS_PENDING_LSB+:KINDS] = ras_pending_reg;
    ras_status[`LVL_STATUS_KIND_LSB+:`LVL_KIND_W] = ras_kind_reg;
    ras_status[`LVL_STATUS_READER_LSB+:`LVL_READER_W] = ras_reader_reg;
    ras_status[`LVL_STATUS_SET_LSB+:`LVL_SET_W] = ras_set_reg;
    ras_status[`LVL_STATUS_WAY_LSB+:`LVL_WAY_W] = ras_way_reg;
    ras_status[`LVL_STATUS_HALF_LSB+:`LVL_HALF_IDX_W] = ras_half_reg;
    ras_status[`LVL_STATUS_SYND_LSB+:`LVL_SYND_W] = ras_syndrome_reg;
    ras_status[`LVL_STATUS_COPIES_LSB+:`LVL_TAG_COPIES] = ras_copies_reg;
  end

  // INTERRUPT ENABLES
  // FATAL has no enable flop, so it reads as 1 and ignores writes.
  always @(posedge clk) begin
    if (rst) begin
      ras_enable_reg <= CTRL_RESET[KINDS-2:0];
    end else begin
      ras_enable_reg <= ctrl_write ? s_csr_wdata[KINDS-2:0] : ras_enable_reg;
    end
  end

  assign ras_enable = {1'b1, ras_enable_reg};

  // INTERRUPT
  // Both bits are flops that take the PENDING bits of the same update, and
  // the enables as they stood before it, so a RAS_CTRL write reaches the
  // interrupt one cycle after it takes effect.
  always @(posedge clk) begin
    if (rst) begin
      ras_irq_reg <= 2'b00;
    end else begin
      ras_irq_reg[0] <= |(pending_next & ras_enable);
      ras_irq_reg[1] <= pending_next[`LVL_KIND_FATAL];
    end
  end

  assign m_ras_irq = ras_irq_reg;

  // ERROR COUNTERS
  wire [COUNT_W:0] ce_sum = {1'b0, ce_write ? {COUNT_W{1'b0}} : ras_ce_count_reg} + {{(COUNT_W + 1 - EVENTS_W) {1'b0}}, s_rev_ce_count};
  wire [COUNT_W:0] ue_sum = {1'b0, ue_write ? {COUNT_W{1'b0}} : ras_ue_count_reg} + {{(COUNT_W + 1 - EVENTS_W) {1'b0}}, s_rev_ue_count};

  always @(posedge clk) begin
    if (rst) begin
      ras_ce_count_reg <= {COUNT_W{1'b0}};
      ras_ue_count_reg <= {COUNT_W{1'b0}};
    end else begin
      ras_ce_count_reg <= ce_sum[COUNT_W] ? {COUNT_W{1'b1}} : ce_sum[COUNT_W-1:0];
      ras_ue_count_reg <= ue_sum[COUNT_W] ? {COUNT_W{1'b1}} : ue_sum[COUNT_W-1:0];
    end
  end

  // ERROR INJECTION
  // The flip mask is built when the register is written. A bit number at or
  // above the width of the chosen word flips nothing.
  wire inject_tag = s_csr_wdata[`LVL_INJECT_TAG];
  wire [BIT_W-1:0] inject_bit0 = s_csr_wdata[`LVL_INJECT_BIT0_LSB+:BIT_W];
  wire [BIT_W-1:0] inject_bit1 = s_csr_wdata[`LVL_INJECT_BIT1_LSB+:BIT_W];
  wire inject_two = s_csr_wdata[`LVL_INJECT_TWO];
  wire [BIT_W-1:0] inject_width = inject_tag ? TAG_BITS : CODE_BITS;
  reg [TAG_WORD_W-1:0] inject_mask;
  integer b;

  always @(*) begin
    inject_mask = {TAG_WORD_W{1'b0}};
    for (b = 0; b < TAG_WORD_W; b = b + 1) begin
      if ((inject_bit0 == b[BIT_W-1:0] && inject_bit0 < inject_width) ||
          (inject_two && inject_bit1 == b[BIT_W-1:0] && inject_bit1 < inject_width))
        inject_mask[b] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      inj_armed_reg <= 1'b0;
      inj_tag_reg   <= 1'b0;
      inj_half_reg  <= {`LVL_HALF_IDX_W{1'b0}};
      inj_copy_reg  <= {`LVL_INJECT_COPY_W{1'b0}};
      inj_bit0_reg  <= {BIT_W{1'b0}};
      inj_bit1_reg  <= {BIT_W{1'b0}};
      inj_two_reg   <= 1'b0;
      inj_mask_reg  <= {TAG_WORD_W{1'b0}};
    end else begin
      inj_armed_reg <= inject_write ? s_csr_wdata[`LVL_INJECT_ARM] : inj_armed_reg && !s_inj_taken;
      inj_tag_reg <= inject_write ? inject_tag : inj_tag_reg;
      inj_half_reg <= inject_write ? s_csr_wdata[`LVL_INJECT_HALF_LSB+:`LVL_HALF_IDX_W] : inj_half_reg;
      inj_copy_reg <= inject_write ? s_csr_wdata[`LVL_INJECT_COPY_LSB+:`LVL_INJECT_COPY_W] : inj_copy_reg;
      inj_bit0_reg <= inject_write ? inject_bit0 : inj_bit0_reg;
      inj_bit1_reg <= inject_write ? inject_bit1 : inj_bit1_reg;
      inj_two_reg <= inject_write ? inject_two : inj_two_reg;
      inj_mask_reg <= inject_write ? inject_mask : inj_mask_reg;
    end
  end

  always @(*) begin
    ras_inject = 64'd0;
    ras_inject[`LVL_INJECT_ARM] = inj_armed_reg;
    ras_inject[`LVL_INJECT_TAG] = inj_tag_reg;
    ras_inject[`LVL_INJECT_HALF_LSB+:`LVL_HALF_IDX_W] = inj_half_reg;
    ras_inject[`LVL_INJECT_COPY_LSB+:`LVL_INJECT_COPY_W] = inj_copy_reg;
    ras_inject[`LVL_INJECT_BIT0_LSB+:BIT_W] = inj_bit0_reg;
    ras_inject[`LVL_INJECT_BIT1_LSB+:BIT_W] = inj_bit1_reg;
    ras_inject[`LVL_INJECT_TWO] = inj_two_reg;
  end

  assign m_inj_armed = inj_armed_reg;
  assign m_inj_tag   = inj_tag_reg;
  assign m_inj_half  = inj_half_reg;
  assign m_inj_copy  = inj_copy_reg;
  assign m_inj_mask  = inj_mask_reg;

endmodule
