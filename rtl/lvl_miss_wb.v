// Writeback buffer and the bank-read engine for victims and probes.
`include "lvl_defs.vh"

module lvl_miss_wb (
    input clk,
    input rst,

    // ALLOCATION FROM THE MISS PIPE
    input                     wba_valid,
    input  [ `LVL_LINE_W-1:0] wba_line,
    input  [  `LVL_WAY_W-1:0] wba_way,
    output                    wb_free_valid,
    output [`LVL_WB_ID_W-1:0] wb_free_id,

    // ENTRY STATE
    output [          2*`LVL_WB_ENTRIES-1:0] wb_state,
    output [            `LVL_WB_ENTRIES-1:0] wb_probed,
    output [            `LVL_WB_ENTRIES-1:0] wb_busy,
    output [            `LVL_WB_ENTRIES-1:0] wb_reading,
    output [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    output [            `LVL_WB_ENTRIES-1:0] wb_freed,

    // PROBE PIPELINE
    input                     prd_valid,
    input                     prd_request,
    input  [  `LVL_SET_W-1:0] prd_set,
    input  [  `LVL_WAY_W-1:0] prd_way,
    output                    prd_ready,
    output                    prd_busy,
    input                     ptake_valid,
    input  [`LVL_WB_ID_W-1:0] ptake_id,
    input                     pfree_valid,
    input  [`LVL_WB_ID_W-1:0] pfree_id,

    // REQUEST CHANNEL
    input                     putm_sent_valid,
    input  [`LVL_WB_ID_W-1:0] putm_sent_id,
    input                     rsp_put_ack,
    input  [`LVL_WB_ID_W-1:0] rsp_id,
    input                     ram_rd_en,
    input  [             3:0] ram_rd_addr,
    output [ `LVL_BEAT_W-1:0] ram_rd_data,
    output                    ram_rd_poison,

    // BANK READS
    output                                     mrd_valid,
    output                                     mrd_part,
    output [                   `LVL_SET_W-1:0] mrd_set,
    output [                   `LVL_WAY_W-1:0] mrd_way,
    input                                      mrd_gnt,
    input  [                  `LVL_BEAT_W-1:0] mrr_data,
    input  [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] mrr_check,

    // ERROR REPORT OF ONE BEAT
    output reg [            `LVL_BEAT_HALVES-1:0] mde_valid,
    output reg [            `LVL_BEAT_HALVES-1:0] mde_uncorrectable,
    output reg [`LVL_BEAT_HALVES*`LVL_SYND_W-1:0] mde_syndrome,
    output reg [                  `LVL_SET_W-1:0] mde_set,
    output reg [                  `LVL_WAY_W-1:0] mde_way,
    output reg                                    mde_part,
    output reg [               `LVL_READER_W-1:0] mde_reader,
    output reg                                    mde_request
);

  localparam ENTRIES = `LVL_WB_ENTRIES;
  localparam ID_W = `LVL_WB_ID_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam SLOT_W = ID_W + 1;
  localparam [SLOT_W-1:0] PROBE_SLOT = ENTRIES;

  localparam [1:0] WB_FREE = 2'd0;
  localparam [1:0] WB_READ = 2'd1;  // victim data being read from the banks
  localparam [1:0] WB_DATA = 2'd2;  // PutM not sent yet
  localparam [1:0] WB_ADDR = 2'd3;  // PutM sent, waiting for PutAck

  reg     [     ENTRIES*2-1:0] state_reg;
  reg     [       ENTRIES-1:0] probed_reg;
  reg     [       ENTRIES-1:0] started_reg;
  reg     [ENTRIES*LINE_W-1:0] line_reg;
  reg     [ ENTRIES*WAY_W-1:0] way_reg;

  // FREE ENTRY
  reg     [          ID_W-1:0] free_id;
  reg                          free_found;
  integer                      i;

  always @* begin
    free_id = {ID_W{1'b0}};
    free_found = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (state_reg[i*2+:2] == WB_FREE) begin
        free_id = i[ID_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  assign wb_free_valid = free_found;
  assign wb_free_id = free_id;

  // READ ENGINE
  // One line is read at a time, as two half-line requests, and a probe read
  // goes ahead of victim reads.
  reg              job_valid_reg;
  reg              job_part_reg;
  reg [SLOT_W-1:0] job_slot_reg;
  reg [ SET_W-1:0] job_set_reg;
  reg [ WAY_W-1:0] job_way_reg;
  reg              job_request_reg;
  reg              prd_pend_reg;
  reg              prd_request_reg;
  reg [ SET_W-1:0] prd_set_reg;
  reg [ WAY_W-1:0] prd_way_reg;
  reg              prd_ready_reg;
  reg [       1:0] rd_valid_reg;
  reg [       1:0] rd_part_reg;
  reg [SLOT_W-1:0] rd_slot_reg     [0:1];
  reg [ SET_W-1:0] rd_set_reg      [0:1];
  reg [ WAY_W-1:0] rd_way_reg      [0:1];
  reg [       1:0] rd_request_reg;

  reg [  ID_W-1:0] victim_id;
  reg              victim_found;

  always @* begin
    victim_id = {ID_W{1'b0}};
    victim_found = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if ((state_reg[i*2+:2] == WB_READ) && !started_reg[i]) begin
        victim_id = i[ID_W-1:0];
        victim_found = 1'b1;
      end
    end
  end

  wire job_done = job_valid_reg && mrd_gnt && job_part_reg;
  wire job_free = !job_valid_reg || job_done;
  wire start_probe = job_free && prd_pend_reg;
  wire start_victim = job_free && !prd_pend_reg && victim_found;

  assign mrd_valid = job_valid_reg;
  assign mrd_part  = job_part_reg;
  assign mrd_set   = job_set_reg;
  assign mrd_way   = job_way_reg;

  always @(posedge clk) begin
    if (rst) begin
      job_valid_reg <= 1'b0;
      prd_pend_reg  <= 1'b0;
      prd_ready_reg <= 1'b0;
      rd_valid_reg  <= 2'b00;
    end else begin
      if (start_probe || start_victim) begin
        job_valid_reg <= 1'b1;
      end else if (job_done) begin
        job_valid_reg <= 1'b0;
      end
      if (prd_valid) begin
        prd_pend_reg  <= 1'b1;
        prd_ready_reg <= 1'b0;
      end else if (start_probe) begin
        prd_pend_reg <= 1'b0;
      end
      if (rd_valid_reg[1] && rd_part_reg[1] && (rd_slot_reg[1] == PROBE_SLOT)) begin
        prd_ready_reg <= 1'b1;
      end
      rd_valid_reg <= {rd_valid_reg[0], job_valid_reg && mrd_gnt};
    end
  end

  always @(posedge clk) begin
    if (prd_valid) begin
      prd_request_reg <= prd_request;
      prd_set_reg <= prd_set;
      prd_way_reg <= prd_way;
    end
    if (start_probe || start_victim) begin
      job_part_reg <= 1'b0;
      job_slot_reg <= prd_pend_reg ? PROBE_SLOT : {1'b0, victim_id};
      job_set_reg <= prd_pend_reg ? prd_set_reg : line_reg[victim_id*LINE_W+:SET_W];
      job_way_reg <= prd_pend_reg ? prd_way_reg : way_reg[victim_id*WAY_W+:WAY_W];
      job_request_reg <= prd_pend_reg && prd_request_reg;
    end else if (job_valid_reg && mrd_gnt) begin
      job_part_reg <= 1'b1;
    end
    rd_part_reg    <= {rd_part_reg[0], job_part_reg};
    rd_slot_reg[0] <= job_slot_reg;
    rd_slot_reg[1] <= rd_slot_reg[0];
    rd_set_reg[0] <= job_set_reg;
    rd_set_reg[1] <= rd_set_reg[0];
    rd_way_reg[0] <= job_way_reg;
    rd_way_reg[1] <= rd_way_reg[0];
    rd_request_reg <= {rd_request_reg[0], job_request_reg};
  end

  assign prd_ready = prd_ready_reg;
  assign prd_busy  = prd_pend_reg || (job_valid_reg && (job_slot_reg == PROBE_SLOT)) || (rd_valid_reg != 2'b00);

  // READ DECODE
  // Each half is written corrected into the buffer. A half that is
  // uncorrectable or poisoned keeps its data as read and sets the poison bit
  // of its beat, which is stored beside the beat.
  localparam HALF_W = `LVL_HALF_W;
  localparam SYND_W = `LVL_SYND_W;

  wire [`LVL_BEAT_W-1:0] beat_data;
  wire [`LVL_BEAT_HALVES-1:0] half_single;
  wire [`LVL_BEAT_HALVES-1:0] half_uncorrectable;
  wire [`LVL_BEAT_HALVES-1:0] half_poisoned;
  wire [`LVL_BEAT_HALVES*SYND_W-1:0] half_syndrome;

  genvar half;
  generate
    for (half = 0; half < `LVL_BEAT_HALVES; half = half + 1) begin : g_decode
      wire [`LVL_CHECK_W-1:0] unused_check;
      wire [HALF_W-1:0] corrected;
      wire uncorrectable;

      lvl_secded u_decode (
          .s_data         (mrr_data[half*HALF_W+:HALF_W]),
          .s_check        (mrr_check[half*`LVL_CHECK_W+:`LVL_CHECK_W]),
          .s_poison       (1'b0),
          .m_check        (unused_check),
          .m_data         (corrected),
          .m_single       (half_single[half]),
          .m_uncorrectable(uncorrectable),
          .m_poisoned     (half_poisoned[half]),
          .m_syndrome     (half_syndrome[half*SYND_W+:SYND_W])
      );

      assign half_uncorrectable[half] = uncorrectable && !half_poisoned[half];
      assign beat_data[half*HALF_W+:HALF_W] =
          (uncorrectable || half_poisoned[half]) ? mrr_data[half*HALF_W+:HALF_W] : corrected;
    end
  endgenerate

  wire beat_poison = |(half_uncorrectable | half_poisoned);

  always @(posedge clk) begin
    if (rst) begin
      mde_valid <= {`LVL_BEAT_HALVES{1'b0}};
    end else begin
      mde_valid <= rd_valid_reg[1] ? (half_single | half_uncorrectable) : {`LVL_BEAT_HALVES{1'b0}};
    end
  end

  always @(posedge clk) begin
    mde_uncorrectable <= half_uncorrectable;
    mde_syndrome      <= half_syndrome;
    mde_set           <= rd_set_reg[1];
    mde_way           <= rd_way_reg[1];
    mde_part          <= rd_part_reg[1];
    mde_reader        <= rd_slot_reg[1][SLOT_W-1] ? `LVL_READER_PROBE : `LVL_READER_VICTIM;
    mde_request       <= rd_request_reg[1];
  end

  // LINE DATA
  // Victim lines and the probe line are held in separate arrays, so each
  // array has a power-of-two depth.
  localparam WORD_W = `LVL_BEAT_W + 1;  // {poison, beat}

  wire probe_write = rd_slot_reg[1][SLOT_W-1];
  wire probe_read = ram_rd_addr[3];
  wire [WORD_W-1:0] victim_rd_data;
  wire [WORD_W-1:0] probe_rd_data;
  reg probe_read_reg;

  always @(posedge clk) begin
    if (ram_rd_en) begin
      probe_read_reg <= probe_read;
    end
  end

  lvl_ram_2p #(
      .DEPTH (2 * ENTRIES),
      .WIDTH (WORD_W),
      .ADDR_W(3)
  ) u_victim_ram (
      .clk    (clk),
      .wr_en  (rd_valid_reg[1] && !probe_write),
      .wr_addr({rd_slot_reg[1][ID_W-1:0], rd_part_reg[1]}),
      .wr_data({beat_poison, beat_data}),
      .rd_en  (ram_rd_en && !probe_read),
      .rd_addr(ram_rd_addr[2:0]),
      .rd_data(victim_rd_data)
  );

  lvl_ram_2p #(
      .DEPTH (2),
      .WIDTH (WORD_W),
      .ADDR_W(1)
  ) u_probe_ram (
      .clk    (clk),
      .wr_en  (rd_valid_reg[1] && probe_write),
      .wr_addr(rd_part_reg[1]),
      .wr_data({beat_poison, beat_data}),
      .rd_en  (ram_rd_en && probe_read),
      .rd_addr(ram_rd_addr[0]),
      .rd_data(probe_rd_data)
  );

  wire [WORD_W-1:0] ram_rd_word = probe_read_reg ? probe_rd_data : victim_rd_data;

  assign ram_rd_data   = ram_rd_word[`LVL_BEAT_W-1:0];
  assign ram_rd_poison = ram_rd_word[`LVL_BEAT_W];

  // ENTRY STATE
  wire victim_read_done = rd_valid_reg[1] && rd_part_reg[1] && !rd_slot_reg[1][SLOT_W-1];
  wire [ID_W-1:0] victim_read_id = rd_slot_reg[1][ID_W-1:0];
  reg [ENTRIES-1:0] freed;

  always @* begin
    freed = {ENTRIES{1'b0}};
    if (rsp_put_ack) begin
      freed[rsp_id] = 1'b1;
    end
    if (pfree_valid) begin
      freed[pfree_id] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= {(ENTRIES * 2) {1'b0}};
      probed_reg  <= {ENTRIES{1'b0}};
      started_reg <= {ENTRIES{1'b0}};
    end else begin
      if (start_victim) begin
        started_reg[victim_id] <= 1'b1;
      end
      if (victim_read_done) begin
        state_reg[victim_read_id*2+:2] <= WB_DATA;
      end
      if (putm_sent_valid) begin
        state_reg[putm_sent_id*2+:2] <= WB_ADDR;
      end
      if (ptake_valid) begin
        probed_reg[ptake_id] <= 1'b1;
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (freed[i]) begin
          state_reg[i*2+:2] <= WB_FREE;
          probed_reg[i] <= 1'b0;
        end
      end
      if (wba_valid) begin
        state_reg[free_id*2+:2] <= WB_READ;
        started_reg[free_id] <= 1'b0;
        probed_reg[free_id] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wba_valid) begin
      line_reg[free_id*LINE_W+:LINE_W] <= wba_line;
      way_reg[free_id*WAY_W+:WAY_W] <= wba_way;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign wb_busy[entry] = (state_reg[entry*2+:2] != WB_FREE);
      assign wb_reading[entry] = (state_reg[entry*2+:2] == WB_READ);
    end
  endgenerate

  assign wb_state  = state_reg;
  assign wb_probed = probed_reg;
  assign wb_line   = line_reg;
  assign wb_freed  = freed;

endmodule
