// Wake events and snoop slot 0 of miss handling.
`include "lvl_defs.vh"

module lvl_miss_event #(
    parameter MSHR_ENTRIES = 16
) (
    input clk,
    input rst,

    // WAKE SOURCES
    input                       fillw_valid,
    input [ `LVL_MSHR_ID_W-1:0] fillw_id,
    input                       fillw_err,
    input                       done_valid,
    input [ `LVL_MSHR_ID_W-1:0] done_id,
    input                       free_valid,
    input [ `LVL_MSHR_ID_W-1:0] free_id,
    input                       retry_valid,
    input [ `LVL_MSHR_ID_W-1:0] retry_id,
    input [`LVL_WB_ENTRIES-1:0] wb_freed,

    // WAKE SLOT
    output reg                      m_wk_valid,
    output reg [   `LVL_WAKE_W-1:0] m_wk_kind,
    output reg [`LVL_WAKE_ID_W-1:0] m_wk_id,
    output reg                      m_wk_err,
    output                          err_free_valid,
    output     [`LVL_MSHR_ID_W-1:0] err_free_id,
    output     [  MSHR_ENTRIES-1:0] wake_block,

    // SNOOP SOURCES
    input                    evict_valid,
    input  [`LVL_LINE_W-1:0] evict_line,
    input                    psnp_valid,
    input  [`LVL_LINE_W-1:0] psnp_line,
    input                    drop_valid,
    input  [`LVL_LINE_W-1:0] drop_line,
    output                   snq_room,
    output                   snq_empty,

    // SNOOP SLOT
    output                   m_snp_valid,
    output [`LVL_LINE_W-1:0] m_snp_line,
    output [ `LVL_TID_W-1:0] m_snp_tid,
    output                   m_snp_all
);

  localparam N = MSHR_ENTRIES;
  localparam ID_W = `LVL_MSHR_ID_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam SNQ_DEPTH = 6;
  localparam SNQ_PTR_W = 3;

  `include "lvl_entry_bit.vh"

  // PENDING WAKES
  reg     [              N-1:0] fill_pend_reg;
  reg     [              N-1:0] fill_err_reg;
  reg     [              N-1:0] free_pend_reg;
  reg     [`LVL_WB_ENTRIES-1:0] putack_pend_reg;
  integer                       i;

  // CHOICE: fill, MSHR free, PutAck
  reg     [           ID_W-1:0] fill_id;
  reg     [           ID_W-1:0] free_pick;
  reg     [   `LVL_WB_ID_W-1:0] putack_id;

  always @* begin
    fill_id   = {ID_W{1'b0}};
    free_pick = {ID_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (fill_pend_reg[i]) begin
        fill_id = i[ID_W-1:0];
      end
      if (free_pend_reg[i]) begin
        free_pick = i[ID_W-1:0];
      end
    end
    putack_id = {`LVL_WB_ID_W{1'b0}};
    for (i = `LVL_WB_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (putack_pend_reg[i]) begin
        putack_id = i[`LVL_WB_ID_W-1:0];
      end
    end
  end

  // A new fill event goes straight out when no older one waits.
  wire send_fill = (|fill_pend_reg) || fillw_valid;
  wire fill_direct = !(|fill_pend_reg) && fillw_valid;
  wire [ID_W-1:0] fill_out_id = fill_direct ? fillw_id : fill_id;
  wire fill_out_err = fill_direct ? fillw_err : |(fill_err_reg & entry_bit(fill_id));

  wire send_free = !send_fill && (|free_pend_reg);
  wire send_putack = !send_fill && !send_free && (|putack_pend_reg);

  wire [N-1:0] fill_clear = (send_fill && !fill_direct) ? entry_bit(fill_id) : {N{1'b0}};
  wire [N-1:0] fill_queue = (fillw_valid && !fill_direct) ? entry_bit(fillw_id) : {N{1'b0}};
  wire [N-1:0] fill_done = done_valid ? entry_bit(done_id) : {N{1'b0}};
  wire [N-1:0] free_clear = send_free ? entry_bit(free_pick) : {N{1'b0}};
  wire [N-1:0] free_fill = free_valid ? entry_bit(free_id) : {N{1'b0}};
  wire [N-1:0] free_retry = retry_valid ? entry_bit(retry_id) : {N{1'b0}};
  wire [N-1:0] free_error = err_free_valid ? entry_bit(fill_out_id) : {N{1'b0}};
  wire [N-1:0] free_set = free_fill | fill_done | free_retry | free_error;

  always @(posedge clk) begin
    if (rst) begin
      fill_pend_reg   <= {N{1'b0}};
      fill_err_reg    <= {N{1'b0}};
      free_pend_reg   <= {N{1'b0}};
      putack_pend_reg <= {`LVL_WB_ENTRIES{1'b0}};
      m_wk_valid      <= 1'b0;
    end else begin
      fill_pend_reg <= (fill_pend_reg & ~fill_clear) | fill_queue | fill_done;
      fill_err_reg  <= (fill_err_reg & ~fill_clear & ~fill_queue & ~fill_done) |
                       (fillw_err ? fill_queue : {N{1'b0}});
      free_pend_reg <= (free_pend_reg & ~free_clear) | free_set;
      putack_pend_reg <= (putack_pend_reg & ~({{(`LVL_WB_ENTRIES - 1) {1'b0}}, send_putack} << putack_id)) |
                         wb_freed;
      m_wk_valid <= send_fill || send_free || send_putack;
    end
  end

  always @(posedge clk) begin
    m_wk_err <= send_fill && fill_out_err;
    if (send_fill) begin
      m_wk_kind <= `LVL_WAKE_FILL;
      m_wk_id   <= {{(`LVL_WAKE_ID_W - ID_W) {1'b0}}, fill_out_id};
    end else if (send_free) begin
      m_wk_kind <= `LVL_WAKE_MSHR_FREE;
      m_wk_id   <= {{(`LVL_WAKE_ID_W - ID_W) {1'b0}}, free_pick};
    end else begin
      m_wk_kind <= `LVL_WAKE_PUT_ACK;
      m_wk_id   <= {{(`LVL_WAKE_ID_W - `LVL_WB_ID_W) {1'b0}}, putack_id};
    end
  end

  // A failed fill keeps its MSHR until the error event is out, and no freed
  // MSHR is reused while its fill event waits.
  assign err_free_valid = send_fill && fill_out_err;
  assign err_free_id = fill_out_id;
  assign wake_block = fill_pend_reg | (fillw_valid ? entry_bit(fillw_id) : {N{1'b0}});

  // SNOOP QUEUE
  // Evictions and probe changes wait for room, a failed upgrade does not, so
  // room is kept for one push beyond the other two.
  reg [   LINE_W-1:0] snq_line_reg[0:SNQ_DEPTH-1];
  reg [SNQ_PTR_W-1:0] snq_count_reg;
  reg [   LINE_W-1:0] next_line   [0:SNQ_DEPTH-1];
  reg [SNQ_PTR_W-1:0] next_count;

  always @* begin
    next_count = snq_count_reg;
    for (i = 0; i < SNQ_DEPTH; i = i + 1) begin
      next_line[i] = snq_line_reg[i];
    end
    if (snq_count_reg != {SNQ_PTR_W{1'b0}}) begin
      for (i = 0; i < SNQ_DEPTH - 1; i = i + 1) begin
        next_line[i] = snq_line_reg[i+1];
      end
      next_count = next_count - 1'b1;
    end
    if (drop_valid) begin
      next_line[next_count] = drop_line;
      next_count = next_count + 1'b1;
    end
    if (evict_valid) begin
      next_line[next_count] = evict_line;
      next_count = next_count + 1'b1;
    end
    if (psnp_valid) begin
      next_line[next_count] = psnp_line;
      next_count = next_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      snq_count_reg <= {SNQ_PTR_W{1'b0}};
    end else begin
      snq_count_reg <= next_count;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SNQ_DEPTH; i = i + 1) begin
      snq_line_reg[i] <= next_line[i];
    end
  end

  assign snq_room = (snq_count_reg <= 3'd3);
  assign snq_empty = (snq_count_reg == {SNQ_PTR_W{1'b0}});
  assign m_snp_valid = (snq_count_reg != {SNQ_PTR_W{1'b0}});
  assign m_snp_line = snq_line_reg[0];
  assign m_snp_tid = {`LVL_TID_W{1'b0}};
  assign m_snp_all = 1'b1;

endmodule
