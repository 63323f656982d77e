`timescale 1ps / 1ps
`include "lvl_defs.vh"

module lvl_l2_bfm
  import lvl_tb_pkg::*;
  import lvl_tso_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst,
    // request channel
    input  logic                       m_l2req_valid,
    input  logic [   `LVL_L2REQ_W-1:0] m_l2req_op,
    input  logic [   `LVL_L2_ID_W-1:0] m_l2req_id,
    input  logic [      `LVL_PA_W-1:0] m_l2req_addr,
    input  logic [    `LVL_SIZE_W-1:0] m_l2req_size,
    input  logic [    `LVL_MASK_W-1:0] m_l2req_mask,
    input  logic [    `LVL_BEAT_W-1:0] m_l2req_data,
    input  logic                       m_l2req_beat,
    input  logic                       m_l2req_last,
    input  logic                       m_l2req_poison,
    output logic [`LVL_L2_CLASSES-1:0] s_l2req_credit,
    // response channel
    output logic                       s_l2rsp_valid,
    output logic [   `LVL_L2RSP_W-1:0] s_l2rsp_op,
    output logic [   `LVL_L2_ID_W-1:0] s_l2rsp_id,
    output logic                       s_l2rsp_state,
    output logic [    `LVL_BEAT_W-1:0] s_l2rsp_data,
    output logic                       s_l2rsp_beat,
    output logic                       s_l2rsp_error,
    // probe channel
    output logic                       s_l2prb_valid,
    output logic [      `LVL_PA_W-1:0] s_l2prb_addr,
    output logic                       s_l2prb_op,
    input  logic                       m_l2prb_credit,
    // store-visibility trace
    input  logic [                1:0] m_vis_valid,
    input  logic [   2*`LVL_TID_W-1:0] m_vis_tid,
    input  logic [    2*`LVL_PA_W-1:0] m_vis_addr,
    input  logic [  2*`LVL_MASK_W-1:0] m_vis_mask,
    input  logic [    2*`LVL_XLEN-1:0] m_vis_data
);

  localparam int DIR_I = 0;
  localparam int DIR_S = 1;
  localparam int DIR_O = 2;
  localparam int BUSY_NONE = 0;
  localparam int BUSY_GRANT = 1;  // Grant scheduled, until GrantAck
  localparam int BUSY_PROBE_WRITE = 2;
  localparam int BUSY_PROBE_READ = 3;
  localparam int REQ = `LVL_L2_CLASS_REQ;
  localparam int ACK = `LVL_L2_CLASS_ACK;
  localparam int PROBE_CREDITS = `LVL_PROBE_CREDITS;

  typedef bit [`LVL_LINE_W-1:0] line_t;

  class lvl_l2_msg;
    int op;
    int id;
    bit [`LVL_PA_W-1:0] addr;
    int size;
    bit [7:0] mask;
    bit [511:0] data;
    bit [1:0] poison;
    longint arrival;
  endclass

  class lvl_l2_line;
    int dir = DIR_I;
    int busy = BUSY_NONE;
    lvl_l2_msg gets[$];
    int get_ids[$];
    bit putm_wait = 0;
    int grant_state = 0;  // 0 none, 1 scheduled, 2 sent and awaiting GrantAck
    int grant_id = 0;
    bit [63:0] ext_mask = 0;
    bit [511:0] ext_data = 0;
    longint probe_sent = 0;
    bit directed = 0;
    bit dirty = 0;  // a store was visible since the unique Grant
  endclass

  class lvl_l2_rsp;
    int op;
    int id;
    bit grant;
    line_t line;
    bit [`LVL_PA_W-1:0] addr;
    bit err;
    bit unique_grant;
    bit [63:0] word;
    longint due;
  endclass

  lvl_l2_line lines[line_t];
  line_t waiting[$];  // lines with misses queued
  line_t get_id_line[int];  // MSHR IDs of misses not yet granted
  lvl_l2_rsp rsp_q[$];
  lvl_l2_rsp beat1;  // second Grant beat, sent in the next cycle
  bit [511:0] beat1_data;
  lvl_l2_msg part;  // first beat of a two-beat message
  longint credit_due[2][$];
  int lsu_credits[2];
  bit [1:0] credit_pulse;
  int ack_reserved;
  int probe_credits;
  bit uc_busy[int];
  int uc_tid[int];  // thread of each uncached write
  bit putm_busy[int];
  int pending_ext;
  int credits_issued[2];  // initial credits of the last reset

  // Beats written back with poison, in order
  typedef struct {
    longint cycle;
    int op;
    line_t line;
    int beat;
  } poison_beat_t;
  poison_beat_t poison_log[$];

  function automatic lvl_l2_line get_line(line_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  function automatic string line_name(line_t line);
    return $sformatf("line %h", {line, 6'b0});
  endfunction

  function automatic int msg_class(int op);
    return (op == `LVL_L2REQ_PROBE_ACK || op == `LVL_L2REQ_PROBE_ACK_DATA || op == `LVL_L2REQ_GRANT_ACK) ?
        ACK : REQ;
  endfunction

  function automatic bit two_beats(int op);
    return op == `LVL_L2REQ_PUTM || op == `LVL_L2REQ_PROBE_ACK_DATA;
  endfunction

  function automatic void return_credit(int cls);
    credit_due[cls].push_back(cycle + rnd(cfg_credit_delay_max + 1));
  endfunction

  function automatic int ack_free();
    return lsu_credits[ACK] - ack_reserved;
  endfunction

  // MESSAGES FROM THE L1D
  function automatic void take_get(lvl_l2_msg msg);
    line_t line = msg.addr[`LVL_PA_W-1:6];
    lvl_l2_line state = get_line(line);
    string kind = msg.op == `LVL_L2REQ_GETS ? "GetS" : "GetM";
    if (msg.addr[5:0] != 0)
      tb_error($sformatf("L2: %s for %h, not a line address", kind, msg.addr));
    if (state.gets.size() > 0 || state.grant_state == 1)
      tb_error($sformatf(
               "L2: %s for %s while a request for it is outstanding", kind, line_name(line)));
    if (state.putm_wait)
      tb_error($sformatf("L2: %s for %s before its PutAck", kind, line_name(line)));
    if (is_mmio_reg_prev(msg.addr))
      tb_error($sformatf("L2: %s for %s, which is MMIO space under the registers", kind, line_name(line)));
    if (l2_get_logging) l2_get_log.push_back('{cycle: cycle, op: msg.op, id: msg.id, line: line, granted: -1});
    model.miss_sent(line, msg.op == `LVL_L2REQ_GETS);
    if (get_id_line.exists(msg.id))
      tb_error($sformatf(
               "L2: %s with MSHR ID %0d, already waiting for %s",
               kind,
               msg.id,
               line_name(
                   get_id_line[msg.id]
               )
               ));
    get_id_line[msg.id] = line;
    if (state.gets.size() == 0) waiting.push_back(line);
    state.gets.push_back(msg);
    state.get_ids.push_back(msg.id);
  endfunction

  function automatic void take_putm(lvl_l2_msg msg);
    line_t line = msg.addr[`LVL_PA_W-1:6];
    lvl_l2_line state = get_line(line);
    lvl_l2_rsp rsp = new();
    stat_putm++;
    if (state.dir != DIR_O)
      tb_error($sformatf("L2: PutM for %s, which the L1D does not own", line_name(line)));
    if (state.putm_wait || putm_busy.exists(msg.id))
      tb_error($sformatf("L2: second PutM for %s or writeback ID %0d", line_name(line), msg.id));
    if (state.gets.size() > 0)
      tb_error($sformatf("L2: PutM for %s with a miss outstanding", line_name(line)));
    if (is_mmio_reg_prev(msg.addr))
      tb_error($sformatf("L2: PutM for %s, which is MMIO space under the registers", line_name(line)));
    model.check_beats(line, msg.data, msg.poison, "PutM");
    void'(model.check_line(line, msg.data, "PutM data"));
    model.putm_sent(line);
    l2_mem[line] = msg.data;
    if (msg.poison != 0) l2_poison[line] = 1;
    state.dir = DIR_I;
    state.dirty = 0;
    state.putm_wait = 1;
    putm_busy[msg.id] = 1;
    rsp.op = `LVL_L2RSP_PUT_ACK;
    rsp.id = msg.id;
    rsp.grant = 0;
    rsp.line = line;
    rsp.err = 0;
    rsp.due = cycle + 1 + rnd(cfg_put_ack_delay + 1);
    rsp_q.push_back(rsp);
  endfunction

  function automatic void take_uncached(lvl_l2_msg msg);
    lvl_l2_rsp rsp = new();
    bit [`LVL_PA_W-1:0] word = {msg.addr[`LVL_PA_W-1:3], 3'b0};
    if (uc_busy.exists(msg.id))
      tb_error($sformatf("L2: uncached ID %0d reused before its response", msg.id));
    if (msg.id != (msg.op == `LVL_L2REQ_UC_WR ? 1 : 0))
      tb_error($sformatf("L2: uncached %s with ID %0d", msg.op == `LVL_L2REQ_UC_WR ? "write" : "read",
                         msg.id));
    if (!is_mmio(msg.addr))
      tb_error($sformatf("L2: uncached access to %h outside the MMIO regions", msg.addr));
    uc_busy[msg.id] = 1;
    rsp.id = msg.id;
    rsp.grant = 0;
    rsp.addr = msg.addr;
    rsp.err = chance(cfg_uc_err_per_mille) || l2_uc_error_next;
    l2_uc_error_next = 0;
    rsp.due = cycle + cfg_l2_latency + rnd(cfg_l2_jitter + 1);
    if (rsp.err) uc_err_at[word] = cycle;
    if (msg.op == `LVL_L2REQ_UC_RD) begin
      stat_uc_reads++;
      match_uncached_read(msg);
      rsp.op = `LVL_L2RSP_UC_RD;
      for (int b = 0; b < 8; b++) rsp.word[8*b+:8] = model.value_now(word + b);
    end else begin
      rsp.op = `LVL_L2RSP_UC_WR;
      uc_tid[msg.id] = model.mmio_write(msg.addr, msg.mask, msg.data[63:0], rsp.err, 1 << msg.size);
      if (!rsp.err)
        for (int b = 0; b < 8; b++) if (msg.mask[b]) mem_write_byte(word + b, msg.data[8*b+:8]);
    end
    rsp_q.push_back(rsp);
  endfunction

  // An uncached read belongs to the MMIO load of some thread that has the turn, with its
  // address and size, once, after every older store of that thread is visible. Two threads can
  // wait at one address, so a started load is taken first, then one whose stores are visible.
  function automatic void match_uncached_read(lvl_l2_msg msg);
    int best = -1;
    int rank = -1;
    lvl_uop u;
    for (int t = 0; t < `LVL_MAX_THREADS; t++) begin
      bit exc;
      bit [`LVL_EXC_W-1:0] cause;
      bit [`LVL_PA_W-1:0] pa;
      int this_rank;
      u = turn_head[t];
      if (u == null || u.op != `LVL_OP_LOAD || u.uc_reads != 0 || u.size != msg.size) continue;
      translate(t, u.va, 0, exc, cause, pa);
      if (exc || pa != msg.addr || !is_mmio(pa)) continue;
      this_rank = u.started ? 2 : model.fifo_empty(t) ? 1 : 0;
      if (this_rank > rank) begin
        best = t;
        rank = this_rank;
      end
    end
    if (best < 0) begin
      tb_error($sformatf(
               "L2: uncached read of %0d bytes at %h is no MMIO load at its turn",
               1 << msg.size,
               msg.addr
               ));
      return;
    end
    u = turn_head[best];
    u.uc_reads++;
    u.uc_cycle = cycle;
    if (!model.fifo_empty(best))
      tb_error($sformatf(
               "L2: uncached read for thread %0d %s before its older stores were visible",
               best,
               u.name()
               ));
  endfunction

  function automatic void take_probe_ack(lvl_l2_msg msg);
    line_t line = msg.addr[`LVL_PA_W-1:6];
    lvl_l2_line state = get_line(line);
    bit with_data = msg.op == `LVL_L2REQ_PROBE_ACK_DATA;
    bit [511:0] value;
    if (state.busy != BUSY_PROBE_WRITE && state.busy != BUSY_PROBE_READ) begin
      tb_error($sformatf("L2: ProbeAck for %s, which has no probe outstanding", line_name(line)));
      return;
    end
    ack_reserved--;
    if (with_data) begin
      if (state.dir != DIR_O)
        tb_error($sformatf(
                 "L2: ProbeAck with data for %s, which the L1D does not own", line_name(line)));
      model.check_beats(line, msg.data, msg.poison, "ProbeAck");
      void'(model.check_line(line, msg.data, "ProbeAck data"));
      l2_mem[line] = msg.data;
      if (msg.poison != 0) l2_poison[line] = 1;
    end else begin
      void'(model.check_line(line, mem_line(line), "L2 copy after a ProbeAck without data"));
    end
    model.probe_done(line, state.probe_sent);
    state.dirty = 0;
    if (state.busy == BUSY_PROBE_WRITE) begin
      if (state.ext_mask != 0) begin
        model.ext_write(line, state.ext_mask, state.ext_data);
        value = mem_line(line);
        for (int b = 0; b < 64; b++) if (state.ext_mask[b]) value[8*b+:8] = state.ext_data[8*b+:8];
        l2_mem[line] = value;
        stat_ext_writes++;
      end
      state.dir = DIR_I;
    end else if (state.dir == DIR_O) begin
      state.dir = DIR_S;
    end
    state.busy = BUSY_NONE;
    pending_ext--;
    if (state.directed) ext_done++;
    state.directed = 0;
  endfunction

  function automatic void take_grant_ack(lvl_l2_msg msg);
    line_t line = msg.addr[`LVL_PA_W-1:6];
    lvl_l2_line state = get_line(line);
    if (state.busy != BUSY_GRANT || state.grant_state != 2) begin
      tb_error($sformatf("L2: GrantAck for %s, which has no Grant awaiting it", line_name(line)));
      return;
    end
    if (msg.id != state.grant_id)
      tb_error($sformatf(
               "L2: GrantAck for %s with ID %0d, the Grant had %0d",
               line_name(
                   line
               ),
               msg.id,
               state.grant_id
               ));
    ack_reserved--;
    state.busy = BUSY_NONE;
    state.grant_state = 0;
  endfunction

  function automatic void take_message(lvl_l2_msg msg);
    string names[8] = '{
        "GetS",
        "GetM",
        "PutM",
        "UcRd",
        "UcWr",
        "ProbeAck",
        "ProbeAckData",
        "GrantAck"
    };
    tb_debug($sformatf(
             "L2: %s id %0d addr %h dir %0d busy %0d",
             names[msg.op],
             msg.id,
             msg.addr,
             get_line(
                 msg.addr[`LVL_PA_W-1:6]
             ).dir,
             get_line(
                 msg.addr[`LVL_PA_W-1:6]
             ).busy
             ));
    case (msg.op)
      `LVL_L2REQ_GETS, `LVL_L2REQ_GETM: take_get(msg);
      `LVL_L2REQ_PUTM: take_putm(msg);
      `LVL_L2REQ_UC_RD, `LVL_L2REQ_UC_WR: take_uncached(msg);
      `LVL_L2REQ_PROBE_ACK, `LVL_L2REQ_PROBE_ACK_DATA: take_probe_ack(msg);
      default: take_grant_ack(msg);
    endcase
    return_credit(msg_class(msg.op));
  endfunction

  function automatic void log_poison(lvl_l2_msg msg, int beat);
    poison_log.push_back('{cycle: cycle, op: msg.op, line: msg.addr[`LVL_PA_W-1:6], beat: beat});
    tb_info($sformatf("L2: %s of line %h beat %0d carries poison",
                      msg.op == `LVL_L2REQ_PUTM ? "PutM" : "ProbeAckData", msg.addr, beat));
  endfunction

  // The L1D holds the line in M, as far as the ports show.
  function automatic bit l1_dirty(line_t line);
    return lines.exists(line) && lines[line].dir == DIR_O && lines[line].dirty;
  endfunction

  function automatic bit l1_may_hold(line_t line);
    return lines.exists(line) && lines[line].dir != DIR_I;
  endfunction

  function automatic bit l1_miss_open(line_t line);
    return lines.exists(line) && (lines[line].gets.size() > 0 || lines[line].grant_state != 0);
  endfunction

  // Beats of the request channel; a message takes its credit with the first beat.
  task automatic take_beat();
    lvl_l2_msg msg;
    if (part != null) begin
      if (!m_l2req_valid || m_l2req_beat != 1 || m_l2req_op != part.op || m_l2req_addr != part.addr ||
          !m_l2req_last) begin
        tb_error($sformatf(
                 "L2: second beat of message %0d for %h missing or wrong", part.op, part.addr));
        part = null;
        return;
      end
      part.data[511:256] = m_l2req_data;
      part.poison[1] = m_l2req_poison;
      if (m_l2req_poison) log_poison(part, 1);
      msg = part;
      part = null;
      take_message(msg);
      return;
    end
    if (!m_l2req_valid) return;
    msg = new();
    msg.op = m_l2req_op;
    msg.id = m_l2req_id;
    msg.addr = m_l2req_addr;
    msg.size = m_l2req_size;
    msg.mask = m_l2req_mask;
    msg.data = 0;
    msg.data[255:0] = m_l2req_data;
    msg.poison = {1'b0, m_l2req_poison};
    msg.arrival = cycle;
    if (m_l2req_poison && !two_beats(msg.op))
      tb_error($sformatf("L2: message %0d for %h carries poison", msg.op, msg.addr));
    if (m_l2req_poison) log_poison(msg, 0);
    if (m_l2req_beat != 0 || m_l2req_last != !two_beats(msg.op)) begin
      tb_error($sformatf(
               "L2: message %0d for %h starts with beat %0d last %0d",
               msg.op,
               msg.addr,
               m_l2req_beat,
               m_l2req_last
               ));
      return;
    end
    if (lsu_credits[msg_class(msg.op)] <= 0) begin
      tb_error($sformatf(
               "L2: message %0d for %h sent without a credit of class %0d",
               msg.op,
               msg.addr,
               msg_class(
                   msg.op
               )
               ));
    end else begin
      lsu_credits[msg_class(msg.op)]--;
    end
    if (two_beats(msg.op)) part = msg;
    else take_message(msg);
  endtask

  // Every L1D store write needs a line the L2 records as owned by the L1D.
  task automatic take_vis(int slot);
    bit [`LVL_PA_W-1:0] addr = m_vis_addr[slot*`LVL_PA_W+:`LVL_PA_W];
    line_t line = addr[`LVL_PA_W-1:6];
    int tid = m_vis_tid[slot*`LVL_TID_W+:`LVL_TID_W];
    stat_vis++;
    tb_debug($sformatf(
             "vis: thread %0d addr %h mask %b data %h",
             tid,
             addr,
             m_vis_mask[slot*`LVL_MASK_W+:`LVL_MASK_W],
             m_vis_data[slot*`LVL_XLEN+:`LVL_XLEN]
             ));
    if (!lines.exists(line) || lines[line].dir != DIR_O)
      tb_error($sformatf(
               "L2: thread %0d store to %h became visible in a line the L1D does not own", tid, addr
               ));
    if (addr[2:0] != 0)
      tb_error($sformatf("L2: visibility record address %h is not 8-byte aligned", addr));
    if (lines.exists(line)) lines[line].dirty = 1;
    model.vis(tid, addr, m_vis_mask[slot*`LVL_MASK_W+:`LVL_MASK_W],
              m_vis_data[slot*`LVL_XLEN+:`LVL_XLEN]);
  endtask

  // SERVICE
  // Start the oldest waiting miss of each idle line; its Grant is due a latency after arrival.
  function automatic void serve_gets();
    for (int i = 0; i < waiting.size(); i++) begin
      line_t line = waiting[i];
      lvl_l2_line state = lines[line];
      lvl_l2_msg msg;
      lvl_l2_rsp rsp;
      if (state.busy != BUSY_NONE || ack_free() <= 0 || l2_line_hold.exists(line)) continue;
      msg = state.gets.pop_front();
      if (state.gets.size() == 0) begin
        waiting.delete(i);
        i--;
      end
      rsp = new();
      rsp.op = msg.op;
      rsp.id = msg.id;
      rsp.grant = 1;
      rsp.line = line;
      rsp.err = 0;
      rsp.due = msg.arrival + (l2_line_latency.exists(line) ? l2_line_latency[line] :
                               cfg_l2_latency) + rnd(cfg_l2_jitter + 1);
      rsp_q.push_back(rsp);
      state.busy = BUSY_GRANT;
      state.grant_state = 1;
      ack_reserved++;
    end
  endfunction

  task automatic send_grant(lvl_l2_rsp rsp);
    lvl_l2_line state = lines[rsp.line];
    bit unique_grant = rsp.op == `LVL_L2REQ_GETM || chance(10 * cfg_exclusive_pct);
    bit [511:0] data = mem_line(rsp.line);
    rsp.err = chance(cfg_grant_err_per_mille) || l2_grant_error.exists(rsp.line) ||
        l2_grant_error_next.exists(rsp.line) || l2_poison.exists(rsp.line);
    l2_grant_error_next.delete(rsp.line);
    rsp.unique_grant = unique_grant;
    stat_grants++;
    model.miss_granted(rsp.line);
    l2_last_grant = rsp.line;
    // beats are taken in this cycle and the next, and the tag is written two cycles later
    if (l2_get_logging && !rsp.err) l2_fill_at[rsp.line] = cycle + 3;
    for (int i = l2_get_log.size() - 1; i >= 0; i--)
    if (l2_get_log[i].id == rsp.id && l2_get_log[i].line == rsp.line && l2_get_log[i].granted < 0) begin
      l2_get_log[i].granted = unique_grant;
      break;
    end
    if (rsp.err) begin
      model.grant_error(rsp.line);
      data = 0;
    end else begin
      void'(model.check_line(rsp.line, data, "Grant data"));
      state.dir = unique_grant ? DIR_O : DIR_S;
      state.dirty = 0;
    end
    s_l2rsp_valid = 1;
    s_l2rsp_op = `LVL_L2RSP_GRANT;
    s_l2rsp_id = rsp.id;
    s_l2rsp_state = unique_grant ? `LVL_GRANT_UNIQUE : `LVL_GRANT_SHARED;
    s_l2rsp_data = data[255:0];
    s_l2rsp_beat = 0;
    s_l2rsp_error = rsp.err;
    beat1 = rsp;
    beat1_data = data;
    tb_debug($sformatf(
             "L2: Grant id %0d %s %s%s",
             rsp.id,
             line_name(
                 rsp.line
             ),
             unique_grant ? "E" : "S",
             rsp.err ? " error" : ""
             ));
    void'(state.get_ids.pop_front());
    get_id_line.delete(rsp.id);
    state.grant_id = rsp.id;
    state.grant_state = 2;
  endtask

  task automatic send_response();
    int best = -1;
    lvl_l2_rsp rsp;
    if (beat1 != null) begin
      s_l2rsp_valid = 1;
      s_l2rsp_op = `LVL_L2RSP_GRANT;
      s_l2rsp_id = beat1.id;
      s_l2rsp_state = beat1.unique_grant ? `LVL_GRANT_UNIQUE : `LVL_GRANT_SHARED;
      s_l2rsp_data = beat1_data[511:256];
      s_l2rsp_beat = 1;
      s_l2rsp_error = beat1.err;
      beat1 = null;
      return;
    end
    foreach (rsp_q[i])
      if (rsp_q[i].due <= cycle && !(l2_put_ack_hold && rsp_q[i].op == `LVL_L2RSP_PUT_ACK && !rsp_q[i].grant) &&
          (best < 0 || rsp_q[i].due < rsp_q[best].due))
        best = i;
    if (best < 0) return;
    rsp = rsp_q[best];
    rsp_q.delete(best);
    if (rsp.grant) begin
      send_grant(rsp);
      return;
    end
    s_l2rsp_valid = 1;
    s_l2rsp_op = rsp.op;
    s_l2rsp_id = rsp.id;
    s_l2rsp_error = rsp.err;
    if (rsp.op == `LVL_L2RSP_PUT_ACK) begin
      lines[rsp.line].putm_wait = 0;
      putm_busy.delete(rsp.id);
    end else begin
      uc_busy.delete(rsp.id);
      s_l2rsp_data[63:0] = rsp.word;
      if (rsp.op == `LVL_L2RSP_UC_WR && uc_tid.exists(rsp.id)) begin
        model.mmio_write_done(uc_tid[rsp.id]);
        uc_tid.delete(rsp.id);
      end
    end
  endtask

  // OTHER CORES
  task automatic send_probe(line_t line, bit to_shared, bit [63:0] mask, bit [511:0] data);
    lvl_l2_line state = lines[line];
    s_l2prb_valid = 1;
    s_l2prb_addr = {line, 6'b0};
    s_l2prb_op = to_shared ? `LVL_PROBE_TO_S : `LVL_PROBE_TO_I;
    state.busy = to_shared ? BUSY_PROBE_READ : BUSY_PROBE_WRITE;
    state.ext_mask = mask;
    state.ext_data = data;
    state.probe_sent = cycle;
    model.probe_start(line);
    tb_debug($sformatf("L2: probe %s to %s", line_name(line), to_shared ? "S" : "I"));
    probe_credits--;
    ack_reserved++;
    pending_ext++;
    stat_probes++;
  endtask

  task automatic other_core();
    line_t line;
    lvl_l2_line state;
    bit [63:0] mask = 0;
    bit [511:0] data = 0;
    // Every probe and Grant reserves the ACK credit of its answer.
    bit can_probe = probe_credits > 0 && ack_free() > 0;
    if (l2_drain) begin
      if (!can_probe) return;
      foreach (lines[candidate])
      if (lines[candidate].dir == DIR_O && lines[candidate].busy == BUSY_NONE &&
            model.written_lines.exists(
              candidate
          )) begin
        send_probe(candidate, 0, 0, 0);
        return;
      end
      return;
    end
    if (ext_reqs.size() > 0) begin
      ext_req_t req = ext_reqs[0];
      if (pending_ext > 0) return;
      state = get_line(req.line);
      if (state.busy != BUSY_NONE) return;
      if (req.read) begin
        if (state.dir == DIR_O) begin
          if (!can_probe) return;
          send_probe(req.line, 1, 0, 0);
          state.directed = 1;
        end else begin
          void'(model.check_line(req.line, mem_line(req.line), "read by another core"));
          ext_done++;
        end
      end else if (state.dir == DIR_I) begin
        bit [511:0] value = mem_line(req.line);
        model.ext_write(req.line, req.mask, req.data);
        for (int b = 0; b < 64; b++) if (req.mask[b]) value[8*b+:8] = req.data[8*b+:8];
        l2_mem[req.line] = value;
        stat_ext_writes++;
        ext_done++;
      end else begin
        if (!can_probe) return;
        send_probe(req.line, 0, req.mask, req.data);
        state.directed = 1;
      end
      void'(ext_reqs.pop_front());
      return;
    end
    if (ext_lines.size() == 0 || !chance(cfg_ext_per_mille)) return;
    line  = ext_lines[rnd(ext_lines.size())];
    state = get_line(line);
    if (state.busy != BUSY_NONE) return;
    if (rnd(100) < cfg_ext_read_pct) begin
      if (state.dir == DIR_O) begin
        if (can_probe) send_probe(line, 1, 0, 0);
      end else begin
        void'(model.check_line(line, mem_line(line), "read by another core"));
      end
      return;
    end
    begin
      int start = rnd(64);
      int count = 1 + rnd(16);
      for (int b = start; b < start + count && b < 64; b++) begin
        mask[b] = 1;
        data[8*b+:8] = rnd(256);
      end
    end
    if (state.dir == DIR_I) begin
      bit [511:0] value = mem_line(line);
      model.ext_write(line, mask, data);
      tb_debug($sformatf("L2: external write %s mask %h", line_name(line), mask));
      for (int b = 0; b < 64; b++) if (mask[b]) value[8*b+:8] = data[8*b+:8];
      l2_mem[line] = value;
      stat_ext_writes++;
    end else if (can_probe) begin
      send_probe(line, 0, mask, data);
    end
  endtask

  // NEGATIVE EDGE: drive this cycle's credits, response beat and probe
  always @(negedge clk) begin
    s_l2req_credit = 0;
    s_l2rsp_valid = 0;
    s_l2rsp_op = 0;
    s_l2rsp_id = 0;
    s_l2rsp_state = 0;
    s_l2rsp_data = 0;
    s_l2rsp_beat = 0;
    s_l2rsp_error = 0;
    s_l2prb_valid = 0;
    s_l2prb_addr = 0;
    s_l2prb_op = 0;
    credit_pulse = 0;
    if (!rst) begin
      for (int c = 0; c < 2; c++)
      if (credit_due[c].size() > 0 && credit_due[c][0] <= cycle && !(c == REQ && l2_req_credit_hold) && !chance(
              10 * cfg_credit_hold_pct
          )) begin
        void'(credit_due[c].pop_front());
        s_l2req_credit[c] = 1;
        credit_pulse[c]   = 1;
      end
      serve_gets();
      send_response();
      other_core();
    end
  end

  // POSITIVE EDGE: take this cycle's trace records, beats and probe credits
  always @(posedge clk) begin
    if (rst) begin
      lines.delete();
      waiting.delete();
      get_id_line.delete();
      rsp_q.delete();
      beat1 = null;
      part  = null;
      uc_busy.delete();
      uc_tid.delete();
      putm_busy.delete();
      for (int c = 0; c < 2; c++) begin
        credit_due[c].delete();
        lsu_credits[c] = 0;
      end
      for (int k = 0; k < cfg_req_credits; k++) credit_due[REQ].push_back(0);
      for (int k = 0; k < cfg_ack_credits; k++) credit_due[ACK].push_back(0);
      credits_issued[REQ] = cfg_req_credits;
      credits_issued[ACK] = cfg_ack_credits;
      ack_reserved = 0;
      probe_credits = PROBE_CREDITS;
      pending_ext = 0;
    end else begin
      for (int slot = 0; slot < 2; slot++) if (m_vis_valid[slot]) take_vis(slot);
      take_beat();
      for (int c = 0; c < 2; c++) if (credit_pulse[c]) lsu_credits[c]++;
      if (m_l2prb_credit) begin
        probe_credits++;
        if (probe_credits > PROBE_CREDITS)
          tb_error("L2: probe credit returned that was never used");
      end
    end
    stat_gets_outstanding += get_id_line.size();
    l2_gets_open = get_id_line.size();
    // quiet and recalled, worked out only at the end of a test
    l2_credits_home = credit_due[REQ].size() == 0 && credit_due[ACK].size() == 0 && credit_pulse == 0;
    if (l2_drain) begin
      l2_idle = rsp_q.size() == 0 && beat1 == null && part == null && ack_reserved == 0 &&
          waiting.size() == 0;
      foreach (lines[line]) if (lines[line].busy != BUSY_NONE) l2_idle = 0;
      l2_drained = l2_idle;
      foreach (lines[line])
      if (lines[line].dir == DIR_O && model.written_lines.exists(line)) l2_drained = 0;
    end
  end

  // End of test: every credit is back with its owner.
  function automatic void end_check();
    if (!l2_idle) tb_error("L2: requests or acknowledgements still outstanding at the end");
    if (probe_credits != PROBE_CREDITS)
      tb_error($sformatf("L2: %0d of %0d probe credits returned", probe_credits, PROBE_CREDITS));
    if (lsu_credits[REQ] + credit_due[REQ].size() != credits_issued[REQ])
      tb_error($sformatf(
               "L2: request credits %0d held and %0d due, %0d issued",
               lsu_credits[REQ],
               credit_due[REQ].size(),
               credits_issued[REQ]
               ));
    if (lsu_credits[ACK] + credit_due[ACK].size() != credits_issued[ACK])
      tb_error($sformatf(
               "L2: acknowledgement credits %0d held and %0d due, %0d issued",
               lsu_credits[ACK],
               credit_due[ACK].size(),
               credits_issued[ACK]
               ));
  endfunction

endmodule
