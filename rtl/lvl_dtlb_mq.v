// DTLB miss queue: merges misses per thread and page and issues page walks.
`include "lvl_defs.vh"

module lvl_dtlb_mq #(
    parameter PORTS = 3
) (
    input wire clk,
    input wire rst,

    // misses from the lookup ports, LS1
    input  wire [                 PORTS-1:0] s_miss_valid,
    input  wire [      PORTS*`LVL_TID_W-1:0] s_miss_tid,
    input  wire [      PORTS*`LVL_VPN_W-1:0] s_miss_vpn,
    input  wire [     PORTS*`LVL_ASID_W-1:0] s_miss_asid,
    input  wire [PORTS*`LVL_SATP_MODE_W-1:0] s_miss_mode,
    input  wire [      PORTS*`LVL_PPN_W-1:0] s_miss_root,
    output reg  [  PORTS*`LVL_WALK_ID_W-1:0] m_miss_id,
    output reg  [                 PORTS-1:0] m_miss_full,

    // SFENCE.VMA of one thread
    input wire                  s_cancel_valid,
    input wire [`LVL_TID_W-1:0] s_cancel_tid,

    // walker request
    output wire                        m_walk_valid,
    output wire [  `LVL_WALK_ID_W-1:0] m_walk_id,
    output wire [      `LVL_TID_W-1:0] m_walk_tid,
    output wire [      `LVL_VPN_W-1:0] m_walk_vpn,
    output wire [`LVL_SATP_MODE_W-1:0] m_walk_mode,
    output wire [     `LVL_ASID_W-1:0] m_walk_asid,
    output wire [      `LVL_PPN_W-1:0] m_walk_root,
    input  wire                        s_walk_ready,

    // walker response
    input wire                      s_walkres_valid,
    input wire [`LVL_WALK_ID_W-1:0] s_walkres_id,

    // entry fill, comb in the response cycle
    output wire                   m_fill_valid,
    output wire [ `LVL_TID_W-1:0] m_fill_tid,
    output wire [ `LVL_VPN_W-1:0] m_fill_vpn,
    output wire [`LVL_ASID_W-1:0] m_fill_asid,

    // WALK wake event
    output wire                      m_wk_valid,
    output wire [   `LVL_WAKE_W-1:0] m_wk_kind,
    output wire [`LVL_WAKE_ID_W-1:0] m_wk_id,
    output wire                      m_wk_err
);

  localparam ENTRIES = 1 << `LVL_WALK_ID_W;
  localparam ID_W = `LVL_WALK_ID_W;
  localparam TID_W = `LVL_TID_W;
  localparam VPN_W = `LVL_VPN_W;
  localparam ASID_W = `LVL_ASID_W;
  localparam MODE_W = `LVL_SATP_MODE_W;
  localparam PPN_W = `LVL_PPN_W;
  localparam CNT_W = 3;

  // ENTRY STATES
  localparam [1:0] MQ_FREE = 2'd0;
  localparam [1:0] MQ_PEND = 2'd1;  // walk not yet sent
  localparam [1:0] MQ_WALK = 2'd2;  // walk outstanding
  localparam [1:0] MQ_DONE = 2'd3;  // response taken, entry filled, waiters woken

  reg [ENTRIES*2-1:0] state_reg;
  reg [ENTRIES*2-1:0] state_next;
  reg [ENTRIES-1:0] cancel_reg;
  reg [ENTRIES-1:0] cancel_next;
  reg [ENTRIES*TID_W-1:0] tid_reg;
  reg [ENTRIES*TID_W-1:0] tid_next;
  reg [ENTRIES*VPN_W-1:0] vpn_reg;
  reg [ENTRIES*VPN_W-1:0] vpn_next;
  reg [ENTRIES*ASID_W-1:0] asid_reg;
  reg [ENTRIES*ASID_W-1:0] asid_next;
  reg [ENTRIES*MODE_W-1:0] mode_reg;
  reg [ENTRIES*MODE_W-1:0] mode_next;
  reg [ENTRIES*PPN_W-1:0] root_reg;
  reg [ENTRIES*PPN_W-1:0] root_next;

  reg wake_valid_reg;
  reg [ID_W-1:0] wake_id_reg;

  // MERGE AND ALLOCATION
  // A miss joins an outstanding walk of its thread, page and ASID, then a
  // miss of a lower port in the same cycle, and otherwise takes the next
  // free entry in port order.
  reg [ENTRIES-1:0] free_entry;
  reg [ENTRIES-1:0] open_entry;
  reg [PORTS*ID_W-1:0] free_slot;
  reg [CNT_W-1:0] free_count;
  reg [PORTS-1:0] joined;
  reg [PORTS-1:0] linked;
  reg [PORTS-1:0] new_entry;
  reg [CNT_W-1:0] rank;
  integer p;
  integer q;
  integer e;

  always @(*) begin
    free_slot  = {PORTS * ID_W{1'b0}};
    free_count = {CNT_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      free_entry[e] = state_reg[e*2+:2] == MQ_FREE;
      open_entry[e] = (state_reg[e*2+:2] == MQ_PEND || state_reg[e*2+:2] == MQ_WALK) && !cancel_reg[e];
      if (free_entry[e]) begin
        for (q = 0; q < PORTS; q = q + 1) begin
          if (free_count == q[CNT_W-1:0]) free_slot[q*ID_W+:ID_W] = e[ID_W-1:0];
        end
        free_count = free_count + 1'b1;
      end
    end

    m_miss_id = {PORTS * ID_W{1'b0}};
    m_miss_full = {PORTS{1'b0}};
    joined = {PORTS{1'b0}};
    linked = {PORTS{1'b0}};
    new_entry = {PORTS{1'b0}};
    rank = {CNT_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (s_miss_valid[p] && open_entry[e]
            && tid_reg[e*TID_W+:TID_W] == s_miss_tid[p*TID_W+:TID_W]
            && vpn_reg[e*VPN_W+:VPN_W] == s_miss_vpn[p*VPN_W+:VPN_W]
            && asid_reg[e*ASID_W+:ASID_W] == s_miss_asid[p*ASID_W+:ASID_W]) begin
          joined[p] = 1'b1;
          m_miss_id[p*ID_W+:ID_W] = e[ID_W-1:0];
        end
      end
      for (q = 0; q < p; q = q + 1) begin
        if (s_miss_valid[p] && !joined[p] && !linked[p] && s_miss_valid[q] && !joined[q]
            && s_miss_tid[q*TID_W+:TID_W] == s_miss_tid[p*TID_W+:TID_W]
            && s_miss_vpn[q*VPN_W+:VPN_W] == s_miss_vpn[p*VPN_W+:VPN_W]
            && s_miss_asid[q*ASID_W+:ASID_W] == s_miss_asid[p*ASID_W+:ASID_W]) begin
          linked[p] = 1'b1;
          m_miss_id[p*ID_W+:ID_W] = m_miss_id[q*ID_W+:ID_W];
          m_miss_full[p] = m_miss_full[q];
        end
      end
      if (s_miss_valid[p] && !joined[p] && !linked[p]) begin
        if (rank < free_count) begin
          new_entry[p] = 1'b1;
          for (q = 0; q < PORTS; q = q + 1) begin
            if (rank == q[CNT_W-1:0]) m_miss_id[p*ID_W+:ID_W] = free_slot[q*ID_W+:ID_W];
          end
        end else begin
          m_miss_full[p] = 1'b1;
        end
        rank = rank + 1'b1;
      end
    end
  end

  // WALK REQUEST
  // A request refused by the walker is held unchanged until it is taken.
  reg [ENTRIES-1:0] pending;
  reg [ID_W-1:0] walk_sel;
  reg hold_reg;
  reg [ID_W-1:0] hold_id_reg;

  always @(*) begin
    walk_sel = {ID_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      pending[e] = state_reg[e*2+:2] == MQ_PEND;
      if (pending[e]) walk_sel = e[ID_W-1:0];
    end
    if (hold_reg) walk_sel = hold_id_reg;
  end

  // Valids are held low in reset because the entry state is unknown before
  // the first reset edge.
  assign m_walk_valid = (|pending) & ~rst;
  assign m_walk_id = walk_sel;
  assign m_walk_tid = tid_reg[walk_sel*TID_W+:TID_W];
  assign m_walk_vpn = vpn_reg[walk_sel*VPN_W+:VPN_W];
  assign m_walk_mode = mode_reg[walk_sel*MODE_W+:MODE_W];
  assign m_walk_asid = asid_reg[walk_sel*ASID_W+:ASID_W];
  assign m_walk_root = root_reg[walk_sel*PPN_W+:PPN_W];

  // RESPONSE
  wire [TID_W-1:0] res_tid = tid_reg[s_walkres_id*TID_W+:TID_W];
  wire res_cancelled = cancel_reg[s_walkres_id] | (s_cancel_valid & (s_cancel_tid == res_tid));

  assign m_fill_valid = s_walkres_valid & ~res_cancelled;
  assign m_fill_tid = res_tid;
  assign m_fill_vpn = vpn_reg[s_walkres_id*VPN_W+:VPN_W];
  assign m_fill_asid = asid_reg[s_walkres_id*ASID_W+:ASID_W];

  // The wake follows the fill by one cycle, so a woken load finds the entry.
  assign m_wk_valid = wake_valid_reg & ~rst;
  assign m_wk_kind = `LVL_WAKE_WALK;
  assign m_wk_id = {{(`LVL_WAKE_ID_W - ID_W) {1'b0}}, wake_id_reg};
  assign m_wk_err = 1'b0;

  // NEXT STATE
  always @(*) begin
    state_next = state_reg;
    cancel_next = cancel_reg;
    tid_next = tid_reg;
    vpn_next = vpn_reg;
    asid_next = asid_reg;
    mode_next = mode_reg;
    root_next = root_reg;

    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (state_reg[e*2+:2] == MQ_DONE) state_next[e*2+:2] = MQ_FREE;
      if (m_walk_valid && s_walk_ready && walk_sel == e[ID_W-1:0]) state_next[e*2+:2] = MQ_WALK;
      if (s_walkres_valid && s_walkres_id == e[ID_W-1:0]) state_next[e*2+:2] = MQ_DONE;
      if (s_cancel_valid && !free_entry[e] && tid_reg[e*TID_W+:TID_W] == s_cancel_tid)
        cancel_next[e] = 1'b1;
    end

    for (p = 0; p < PORTS; p = p + 1) begin
      if (new_entry[p]) begin
        for (e = 0; e < ENTRIES; e = e + 1) begin
          if (m_miss_id[p*ID_W+:ID_W] == e[ID_W-1:0]) begin
            state_next[e*2+:2] = MQ_PEND;
            cancel_next[e] = s_cancel_valid && s_miss_tid[p*TID_W+:TID_W] == s_cancel_tid;
            tid_next[e*TID_W+:TID_W] = s_miss_tid[p*TID_W+:TID_W];
            vpn_next[e*VPN_W+:VPN_W] = s_miss_vpn[p*VPN_W+:VPN_W];
            asid_next[e*ASID_W+:ASID_W] = s_miss_asid[p*ASID_W+:ASID_W];
            mode_next[e*MODE_W+:MODE_W] = s_miss_mode[p*MODE_W+:MODE_W];
            root_next[e*PPN_W+:PPN_W] = s_miss_root[p*PPN_W+:PPN_W];
          end
        end
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= {ENTRIES * 2{1'b0}};
      cancel_reg <= {ENTRIES{1'b0}};
      wake_valid_reg <= 1'b0;
      wake_id_reg <= {ID_W{1'b0}};
      hold_reg <= 1'b0;
      hold_id_reg <= {ID_W{1'b0}};
    end else begin
      hold_reg <= m_walk_valid & ~s_walk_ready;
      hold_id_reg <= walk_sel;
      state_reg <= state_next;
      cancel_reg <= cancel_next;
      wake_valid_reg <= s_walkres_valid;
      wake_id_reg <= s_walkres_id;
    end
  end

  // entry payload, qualified by state
  always @(posedge clk) begin
    tid_reg  <= tid_next;
    vpn_reg  <= vpn_next;
    asid_reg <= asid_next;
    mode_reg <= mode_next;
    root_reg <= root_next;
  end

endmodule
