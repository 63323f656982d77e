// Victim way choice in one set: ways held elsewhere are excluded, then PLRU picks.
`include "lvl_defs.vh"

module lvl_miss_victim #(
    parameter MSHR_ENTRIES = 16,
    parameter LOCKS = 6,
    parameter KEEP_SLOTS = `LVL_KEEP_SLOTS
) (
    // SET AND ITS TAG READ
    input [           `LVL_SET_W-1:0] set_index,
    input [ `LVL_WAYS*`LVL_TAG_W-1:0] set_tags,
    input [`LVL_WAYS*`LVL_MESI_W-1:0] state,
    input [          `LVL_PLRU_W-1:0] plru,
    input [            `LVL_WAYS-1:0] skip,

    // WAYS HELD ELSEWHERE
    input [            MSHR_ENTRIES-1:0] mshr_valid,
    input [          MSHR_ENTRIES*2-1:0] mshr_phase,
    input [MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input [ MSHR_ENTRIES*`LVL_WAY_W-1:0] mshr_way,
    input [                         1:0] fcam_valid,
    input [           2*`LVL_LINE_W-1:0] fcam_line,
    input [            2*`LVL_WAY_W-1:0] fcam_way,
    input [                   LOCKS-1:0] lk_valid,
    input [       LOCKS*`LVL_LINE_W-1:0] lk_line,
    input [                         7:0] prot_valid,
    input [            8*`LVL_SET_W-1:0] prot_set,
    input [            8*`LVL_WAY_W-1:0] prot_way,
    input                                prb_set_valid,
    input [              `LVL_SET_W-1:0] prb_set,
    input                                prb_way_valid,
    input [              `LVL_SET_W-1:0] prb_way_set,
    input [              `LVL_WAY_W-1:0] prb_way,

    // WAYS UNDER REPAIR, BEING RETIRED OR DISABLED
    input [           KEEP_SLOTS-1:0] keep_valid,
    input [KEEP_SLOTS*`LVL_SET_W-1:0] keep_set,
    input [KEEP_SLOTS*`LVL_WAY_W-1:0] keep_way,
    input [       `LVL_WAY_SLOTS-1:0] way_disable,

    // CHOICE
    output                   found,
    output [ `LVL_WAY_W-1:0] way,
    output [`LVL_MESI_W-1:0] way_state
);

  localparam N = MSHR_ENTRIES;
  localparam LINE_W = `LVL_LINE_W;
  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam TAGS_W = `LVL_WAYS * `LVL_TAG_W;
  localparam STATE_W = `LVL_WAYS * `LVL_MESI_W;

  localparam [1:0] PHASE_VICTIM = 2'd0;  // MSHR phase before its victim is chosen

  // Ways that no victim choice may take in a set: reserved by an MSHR or a
  // fill not yet installed, just installed, locked by the drain, or held by
  // the probe pipe.
  // Locks are matched on the line against the tags read, because the lock
  // list can name a line before its way is known. Only valid ways are
  // matched, because the tag of a way never filled since reset is unknown.
  function [`LVL_WAYS-1:0] excluded;
    input [SET_W-1:0] set;
    input [N-1:0] valid;
    input [N*2-1:0] phase;
    input [N*LINE_W-1:0] lines;
    input [N*WAY_W-1:0] ways;
    input [1:0] fvalid;
    input [2*LINE_W-1:0] flines;
    input [2*WAY_W-1:0] fways;
    input [TAGS_W-1:0] tags;
    input [STATE_W-1:0] states;
    input [LOCKS-1:0] lvalid;
    input [LOCKS*LINE_W-1:0] llines;
    input [7:0] rvalid;
    input [8*SET_W-1:0] rsets;
    input [8*WAY_W-1:0] rways;
    input pset_valid;
    input [SET_W-1:0] pset;
    input pway_valid;
    input [SET_W-1:0] pway_set;
    input [WAY_W-1:0] pway;
    integer i, w;
    begin
      excluded = {`LVL_WAYS{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (valid[i] && (phase[i*2+:2] != PHASE_VICTIM) && (lines[i*LINE_W+:SET_W] == set)) begin
          excluded[ways[i*WAY_W+:WAY_W]] = 1'b1;
        end
      end
      for (i = 0; i < 2; i = i + 1) begin
        if (fvalid[i] && (flines[i*LINE_W+:SET_W] == set)) begin
          excluded[fways[i*WAY_W+:WAY_W]] = 1'b1;
        end
      end
      for (i = 0; i < LOCKS; i = i + 1) begin
        for (w = 0; w < `LVL_WAYS; w = w + 1) begin
          if (lvalid[i] && (states[w*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I) &&
              (llines[i*LINE_W+:LINE_W] == {tags[w*`LVL_TAG_W+:`LVL_TAG_W], set})) begin
            excluded[w] = 1'b1;
          end
        end
      end
      for (i = 0; i < 8; i = i + 1) begin
        if (rvalid[i] && (rsets[i*SET_W+:SET_W] == set)) begin
          excluded[rways[i*WAY_W+:WAY_W]] = 1'b1;
        end
      end
      if (pway_valid && (pway_set == set)) begin
        excluded[pway] = 1'b1;
      end
      if (pset_valid && (pset == set)) begin
        excluded = {`LVL_WAYS{1'b1}};
      end
    end
  endfunction

  wire [`LVL_WAYS-1:0] exclude = skip | excluded(
      set_index,
      mshr_valid,
      mshr_phase,
      mshr_line,
      mshr_way,
      fcam_valid,
      fcam_line,
      fcam_way,
      set_tags,
      state,
      lk_valid,
      lk_line,
      prot_valid,
      prot_set,
      prot_way,
      prb_set_valid,
      prb_set,
      prb_way_valid,
      prb_way_set,
      prb_way
  );

  // Disabled ways are invalid and would otherwise be chosen first.
  reg [`LVL_WAYS-1:0] kept;
  integer s;

  always @* begin
    kept = way_disable[set_index*`LVL_WAYS+:`LVL_WAYS];
    for (s = 0; s < KEEP_SLOTS; s = s + 1) begin
      if (keep_valid[s] && (keep_set[s*SET_W+:SET_W] == set_index)) begin
        kept[keep_way[s*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  // INVALID WAYS FIRST
  reg [`LVL_WAYS-1:0] invalid;
  integer w;

  always @* begin
    for (w = 0; w < `LVL_WAYS; w = w + 1) begin
      invalid[w] = (state[w*`LVL_MESI_W+:`LVL_MESI_W] == `LVL_MESI_I);
    end
  end

  wire [`LVL_WAYS-1:0] allowed = ~exclude & ~kept;
  wire [`LVL_WAYS-1:0] free_ways = allowed & invalid;
  wire [`LVL_WAYS-1:0] mask = (|free_ways) ? free_ways : allowed;

  // TREE WALK
  // Every node's choice is formed from the mask at once, and the chosen
  // way's state is picked through the same nodes, so that it does not wait
  // for the way number.
  localparam MESI_W = `LVL_MESI_W;

  reg [          3:0] pair_up;
  reg [          3:0] pair_any;
  reg [ 4*MESI_W-1:0] pair_state;
  reg [          1:0] quad_up;
  reg [ 2*MESI_W-1:0] quad_state;
  integer p;

  always @* begin
    for (p = 0; p < 4; p = p + 1) begin
      pair_any[p] = |mask[2*p+:2];
      pair_up[p] = mask[2*p+1] && (plru[3+p] || !mask[2*p]);
      pair_state[p*MESI_W+:MESI_W] = pair_up[p] ? state[(2*p+1)*MESI_W+:MESI_W] : state[2*p*MESI_W+:MESI_W];
    end
    for (p = 0; p < 2; p = p + 1) begin
      quad_up[p] = pair_any[2*p+1] && (plru[1+p] || !pair_any[2*p]);
      quad_state[p*MESI_W+:MESI_W] = quad_up[p] ? pair_state[(2*p+1)*MESI_W+:MESI_W] : pair_state[2*p*MESI_W+:MESI_W];
    end
  end

  wire upper = (|mask[7:4]) && (plru[0] || !(|mask[3:0]));
  wire upper_pair = upper ? quad_up[1] : quad_up[0];
  wire upper_way = pair_up[{upper, upper_pair}];

  assign found = |mask;
  assign way = {upper, upper_pair, upper_way};
  assign way_state = upper ? quad_state[MESI_W+:MESI_W] : quad_state[0+:MESI_W];

endmodule
