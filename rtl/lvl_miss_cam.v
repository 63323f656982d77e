// Line CAM of both load misses and the side request, and the answer of each.
`include "lvl_defs.vh"

module lvl_miss_cam #(
    parameter MSHR_ENTRIES = 16
) (
    // REQUESTS
    input [              1:0] mq_valid,
    input [2*`LVL_LINE_W-1:0] mq_line,
    input [              1:0] mq_bad,
    input                     own_valid,
    input [  `LVL_LINE_W-1:0] own_line,
    input                     rest_valid,
    input [  `LVL_LINE_W-1:0] rest_line,
    input                     rest_load,

    // MSHRS, FILLS AND WRITEBACKS
    input [               MSHR_ENTRIES-1:0] mshr_valid,
    input [   MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input [                            1:0] fcam_valid,
    input [              2*`LVL_LINE_W-1:0] fcam_line,
    input [           2*`LVL_MSHR_ID_W-1:0] fcam_id,
    input [            `LVL_WB_ENTRIES-1:0] wb_busy,
    input [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,

    // FREE ENTRIES AND HOLDS
    input                      free_any,
    input                      free_two,
    input [`LVL_MSHR_ID_W-1:0] free_lo,
    input [`LVL_MSHR_ID_W-1:0] free_hi,
    input                      side_any,
    input [`LVL_MSHR_ID_W-1:0] side_lo,
    input [`LVL_MSHR_ID_W-1:0] side_hi,
    input                      pipe_hold,
    input                      block_loads,

    // LOAD PIPE ANSWERS
    output                          alloc0,
    output                          alloc1,
    output     [`LVL_MSHR_ID_W-1:0] slot1,
    output reg [               1:0] status0,
    output reg [`LVL_MSHR_ID_W-1:0] id0,
    output reg [               1:0] status1,
    output reg [`LVL_MSHR_ID_W-1:0] id1,
    output                          same01,
    output     [  `LVL_MSHR_ID_W:0] mshr_hit0,
    output     [  `LVL_MSHR_ID_W:0] mshr_hit1,

    // SIDE ANSWER
    output                      attachs,
    output                      wbs,
    output [  `LVL_WB_ID_W-1:0] wbs_id,
    output                      allocs,
    output [`LVL_MSHR_ID_W-1:0] slots,
    output [`LVL_MSHR_ID_W-1:0] ids,
    output [  `LVL_MSHR_ID_W:0] mshr_hits,
    output                      rest_answer
);

  localparam ID_W = `LVL_MSHR_ID_W;
  localparam N = MSHR_ENTRIES;
  localparam LINE_W = `LVL_LINE_W;

  localparam [1:0] MR_ATTACH = 2'd0;
  localparam [1:0] MR_ALLOC = 2'd1;
  localparam [1:0] MR_FULL = 2'd2;
  localparam [1:0] MR_WB = 2'd3;

  // LINE CAM
  function [ID_W:0] cam_mshr;
    input [LINE_W-1:0] line;
    input [N-1:0] valid;
    input [N*LINE_W-1:0] lines;
    integer i;
    begin
      cam_mshr = {(ID_W + 1) {1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (valid[i] && (lines[i*LINE_W+:LINE_W] == line)) begin
          cam_mshr = {1'b1, i[ID_W-1:0]};
        end
      end
    end
  endfunction

  function [ID_W:0] cam_fill;
    input [LINE_W-1:0] line;
    input [1:0] valid;
    input [2*LINE_W-1:0] lines;
    input [2*ID_W-1:0] fids;
    integer i;
    begin
      cam_fill = {(ID_W + 1) {1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        if (valid[i] && (lines[i*LINE_W+:LINE_W] == line)) begin
          cam_fill = {1'b1, fids[i*ID_W+:ID_W]};
        end
      end
    end
  endfunction

  function [`LVL_WB_ID_W:0] cam_wb;
    input [LINE_W-1:0] line;
    input [`LVL_WB_ENTRIES-1:0] busy;
    input [`LVL_WB_ENTRIES*LINE_W-1:0] lines;
    integer i;
    begin
      cam_wb = {(`LVL_WB_ID_W + 1) {1'b0}};
      for (i = 0; i < `LVL_WB_ENTRIES; i = i + 1) begin
        if (busy[i] && (lines[i*LINE_W+:LINE_W] == line)) begin
          cam_wb = {1'b1, i[`LVL_WB_ID_W-1:0]};
        end
      end
    end
  endfunction


  // CAM PER REQUESTER
  wire [LINE_W-1:0] line0 = mq_line[0+:LINE_W];
  wire [LINE_W-1:0] line1 = mq_line[LINE_W+:LINE_W];

  assign mshr_hit0 = cam_mshr(line0, mshr_valid, mshr_line);
  assign mshr_hit1 = cam_mshr(line1, mshr_valid, mshr_line);
  // A load attaches to the fill in F1, whose event it meets in its own LS1.
  // Every other requester waits for the install instead, because the MSHR of
  // a fill can already serve another line.
  wire [1:0] fcam_attach = {1'b0, fcam_valid[0]};
  wire [ID_W:0] fill_hit0 = cam_fill(line0, fcam_attach, fcam_line, fcam_id);
  wire [ID_W:0] fill_hit1 = cam_fill(line1, fcam_attach, fcam_line, fcam_id);
  wire [`LVL_WB_ID_W:0] wb_hit0 = cam_wb(line0, wb_busy, wb_line);
  wire [`LVL_WB_ID_W:0] wb_hit1 = cam_wb(line1, wb_busy, wb_line);

  // PIPE 0
  wire attach0 = mshr_hit0[ID_W] || fill_hit0[ID_W];
  wire [ID_W-1:0] attach_id0 = mshr_hit0[ID_W] ? mshr_hit0[ID_W-1:0] : fill_hit0[ID_W-1:0];
  wire wb0 = !attach0 && wb_hit0[`LVL_WB_ID_W];
  wire new0 = mq_valid[0] && !attach0 && !wb0;
  assign alloc0 = new0 && free_any && !pipe_hold && !mq_bad[0];

  always @* begin
    if (attach0) begin
      status0 = MR_ATTACH;
      id0 = attach_id0;
    end else if (wb0) begin
      status0 = MR_WB;
      id0 = {{(ID_W - `LVL_WB_ID_W) {1'b0}}, wb_hit0[`LVL_WB_ID_W-1:0]};
    end else if (alloc0) begin
      status0 = MR_ALLOC;
      id0 = free_lo;
    end else begin
      status0 = MR_FULL;
      id0 = {ID_W{1'b0}};
    end
  end

  // PIPE 1
  // A second miss on pipe 0's line takes pipe 0's answer.
  assign same01 = mq_valid[0] && (line1 == line0);
  wire attach1 = !same01 && (mshr_hit1[ID_W] || fill_hit1[ID_W]);
  wire [ID_W-1:0] attach_id1 = mshr_hit1[ID_W] ? mshr_hit1[ID_W-1:0] : fill_hit1[ID_W-1:0];
  wire wb1 = !same01 && !attach1 && wb_hit1[`LVL_WB_ID_W];
  wire new1 = mq_valid[1] && !same01 && !attach1 && !wb1;
  assign alloc1 = new1 && (alloc0 ? free_two : free_any) && !pipe_hold && !mq_bad[1];
  assign slot1  = alloc0 ? free_hi : free_lo;

  always @* begin
    if (same01) begin
      status1 = (status0 == MR_ALLOC) ? MR_ATTACH : status0;
      id1 = id0;
    end else if (attach1) begin
      status1 = MR_ATTACH;
      id1 = attach_id1;
    end else if (wb1) begin
      status1 = MR_WB;
      id1 = {{(ID_W - `LVL_WB_ID_W) {1'b0}}, wb_hit1[`LVL_WB_ID_W-1:0]};
    end else if (alloc1) begin
      status1 = MR_ALLOC;
      id1 = slot1;
    end else begin
      status1 = MR_FULL;
      id1 = {ID_W{1'b0}};
    end
  end

  // SIDE
  // The ownership request and the other side requesters are looked up
  // apart, and the ownership request's valid only picks the answer at the
  // end, because it arrives late from the store queue.
  localparam WB_W = `LVL_WB_ID_W;

  wire [2*LINE_W-1:0] side_lines = {rest_line, own_line};
  wire [         1:0] side_loads = {rest_load, 1'b0};
  wire [         1:0] loads_alloc = {1'b0, alloc0} + {1'b0, alloc1};
  // With one load allocating, the side takes another free entry.
  wire [    ID_W-1:0] side_other = (side_hi != free_lo) ? side_hi : side_lo;
  wire side_room = side_any && ((loads_alloc == 2'd0) || ((loads_alloc == 2'd1) && (side_other != free_lo)));
  assign slots = (loads_alloc == 2'd0) ? side_lo : side_other;

  wire [       1:0] side_attach;
  wire [       1:0] side_wb;
  wire [       1:0] side_free;
  wire [       1:0] side_alloc;
  wire [2*ID_W-1:0] side_id;
  wire [2*WB_W-1:0] side_wb_id;
  wire [2*ID_W+1:0] side_hit;

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire [LINE_W-1:0] line = side_lines[side*LINE_W+:LINE_W];
      wire [ID_W:0] mshr_hit = cam_mshr(line, mshr_valid, mshr_line);
      wire [ID_W:0] fill_hit = cam_fill(line, fcam_valid, fcam_line, fcam_id);
      wire [WB_W:0] wb_hit = cam_wb(line, wb_busy, wb_line);
      wire same0 = alloc0 && (line == line0);
      wire same1 = alloc1 && (line == line1);
      wire attach = mshr_hit[ID_W] || same0 || same1;
      wire [ID_W-1:0] attach_id = mshr_hit[ID_W] ? mshr_hit[ID_W-1:0] : same0 ? free_lo : slot1;

      assign side_attach[side] = attach;
      assign side_wb[side] = !attach && wb_hit[WB_W];
      assign side_free[side] = !wb_hit[WB_W] && !fill_hit[ID_W] && (!side_loads[side] || !block_loads);
      assign side_alloc[side] = !attach && side_free[side] && side_room;
      assign side_id[side*ID_W+:ID_W] = attach ? attach_id : slots;
      assign side_wb_id[side*WB_W+:WB_W] = wb_hit[WB_W-1:0];
      assign side_hit[side*(ID_W+1)+:ID_W+1] = mshr_hit;
    end
  endgenerate

  assign attachs = own_valid ? side_attach[0] : side_attach[1];
  assign wbs = own_valid ? side_wb[0] : side_wb[1];
  assign wbs_id = own_valid ? side_wb_id[0+:WB_W] : side_wb_id[WB_W+:WB_W];
  assign allocs = own_valid ? side_alloc[0] : (rest_valid && side_alloc[1]);
  assign ids = own_valid ? side_id[0+:ID_W] : side_id[ID_W+:ID_W];
  assign mshr_hits = own_valid ? side_hit[0+:ID_W+1] : side_hit[ID_W+1+:ID_W+1];

  // An answer for the rest whatever its valid, for a grant that checks its
  // own requester. It is formed for each pair of load allocations, which
  // then only pick one, because they wait for the load misses' line CAM.
  wire rest_hit = side_hit[2*ID_W+1];
  wire rest_same0 = rest_line == line0;
  wire rest_same1 = rest_line == line1;
  wire rest_free = side_free[1];
  wire rest_one = side_any && (side_other != free_lo);
  wire answer_none = rest_hit || (rest_free && side_any);
  wire answer_first = rest_hit || rest_same0 || (rest_free && rest_one);
  wire answer_second = rest_hit || rest_same1 || (rest_free && rest_one);
  wire answer_both = rest_hit || rest_same0 || rest_same1;

  assign rest_answer = alloc0 ? (alloc1 ? answer_both : answer_first) : (alloc1 ? answer_second : answer_none);

endmodule
