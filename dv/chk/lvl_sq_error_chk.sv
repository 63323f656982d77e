// Maintenance groups keep their line and handshake, and the drain's error reports and stops agree.
`include "lvl_defs.vh"

module lvl_sq_error_chk #(
    parameter SLOTS = 6
) (
    input logic clk,
    input logic rst,

    input logic                     m_mnd_valid,
    input logic                     s_mnd_ready,
    input logic [ `LVL_MAINT_W-1:0] m_mnd_action,
    input logic [  `LVL_SYND_W-1:0] m_mnd_syndrome,
    input logic [  `LVL_LINE_W-1:0] m_mnd_line,
    input logic [            6-1:0] m_lk_valid,
    input logic [6*`LVL_LINE_W-1:0] m_lk_line,
    input logic [        SLOTS-1:0] sl_mnt,

    input logic [`LVL_HALVES-1:0] m_dde_valid,
    input logic [`LVL_HALVES-1:0] m_dde_uncorrectable,
    input logic [`LVL_HALVES-1:0] m_dde_poison,
    input logic                   m_dtr_valid,
    input logic [  `LVL_WAYS-1:0] m_dtr_ways,

    input logic tag_dsw,
    input logic rd2_dsw,
    input logic kill_reg,
    input logic kill_next,
    input logic amo_fault,

    input logic [      SLOTS*4-1:0] fl_state,
    input logic                     s_t3_gnt,
    input logic [SLOTS*SLOTS-1:0] way_locked,
    input logic                     look_valid,
    input logic [              2:0] look_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // MAINTENANCE GROUP
  a_one_maintenance :
  assert property ($countones(sl_mnt) <= 1);

  a_mnd_hold :
  assert property (m_mnd_valid && !s_mnd_ready |=> m_mnd_valid && $stable(
      m_mnd_action
  ) && $stable(
      m_mnd_syndrome
  ) && $stable(
      m_mnd_line
  ));

  // The group holds its line locked until the queue takes its end.
  logic mnd_locked;
  always_comb begin
    mnd_locked = 1'b0;
    for (int s = 0; s < 6; s++)
    if (m_lk_valid[s] && m_lk_line[s*`LVL_LINE_W+:`LVL_LINE_W] == m_mnd_line) mnd_locked = 1'b1;
  end
  a_mnd_locked :
  assert property (m_mnd_valid |-> mnd_locked);

  // A maintenance group in D1 waits only for a lock of the line in its own way. Every other
  // wait is for a deferred state write or for another group's lookup, which end within the
  // slots in flight.
  localparam int D1_BOUND = 2 * SLOTS;
  localparam logic [3:0] S_LOOK = 4'd1;
  logic mnt_look;
  logic mnt_looked;
  logic own_locked;
  int   d1_wait;
  always_comb begin
    mnt_look   = 1'b0;
    mnt_looked = 1'b0;
    own_locked = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (sl_mnt[s] && fl_state[s*4+:4] == S_LOOK) begin
        mnt_look = 1'b1;
        if (look_valid && look_slot == 3'(s) && s_t3_gnt) mnt_looked = 1'b1;
        for (int j = 0; j < SLOTS; j++) if (j != s && way_locked[j*SLOTS+s]) own_locked = 1'b1;
      end
    end
  end
  always_ff @(posedge clk) begin
    if (rst || !mnt_look || mnt_looked || own_locked) d1_wait <= 0;
    else if (s_t3_gnt) d1_wait <= d1_wait + 1;
  end
  a_mnt_d1_bound :
  assert property (d1_wait <= D1_BOUND);

  // REPORTS
  a_dde_nested :
  assert property ((m_dde_poison & ~m_dde_uncorrectable) == '0 &&
                   (m_dde_uncorrectable & ~m_dde_valid) == '0);
  a_dtr_ways :
  assert property (m_dtr_valid |-> m_dtr_ways != '0);

  // STOPS AND STATE WRITES
  // The state write of a group deferred to D3 never meets one from D2.
  a_dsw_single :
  assert property (!(tag_dsw && rd2_dsw));
  a_stop_no_state :
  assert property (kill_next |-> !rd2_dsw);
  a_fault_no_stop :
  assert property (!(kill_next && amo_fault));

endmodule

bind lvl_sq_group lvl_sq_error_chk u_lvl_sq_error_chk (
    .way_locked(u_lookup.way_locked),
    .*
);
