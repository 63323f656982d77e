// Data TLB: 48-entry fully associative translation cache with three lookup ports.
`include "lvl_defs.vh"

module lvl_dtlb #(
    parameter THREADS = 4
) (
    input wire clk,
    input wire rst,

    // lookup, LS0
    input wire [           3-1:0] s_tlbq_valid,
    input wire [3*`LVL_TID_W-1:0] s_tlbq_tid,
    // Base bits above the page number reach the canonical check through the
    // LS1 virtual address instead.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 3*`LVL_XLEN-1:0] s_tlbq_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [3*`LVL_OFF_W-1:0] s_tlbq_offset,

    // lookup, LS1
    input wire [3*`LVL_XLEN-1:0] s_tlbq_va,
    input wire [          3-1:0] s_tlbq_store,
    input wire [          3-1:0] s_tlbq_kill,

    // response, LS1
    output reg  [               3-1:0] m_tlbr_hit,
    output reg  [     3*`LVL_PA_W-1:0] m_tlbr_pa,
    output reg  [               3-1:0] m_tlbr_miss,
    output wire [3*`LVL_WALK_ID_W-1:0] m_tlbr_walk_id,
    output reg  [               3-1:0] m_tlbr_mq_full,
    output reg  [               3-1:0] m_tlbr_pf,
    output reg  [               3-1:0] m_tlbr_af,
    output reg  [   3*`LVL_PGSZ_W-1:0] m_tlbr_pgsz,

    // translation context
    input wire [THREADS*`LVL_SATP_MODE_W-1:0] s_satp_mode,
    input wire [     THREADS*`LVL_ASID_W-1:0] s_satp_asid,
    input wire [      THREADS*`LVL_PPN_W-1:0] s_satp_ppn,
    input wire [     THREADS*`LVL_PRIV_W-1:0] s_priv,
    input wire [                 THREADS-1:0] s_sum,
    input wire [                 THREADS-1:0] s_mxr,

    // SFENCE.VMA
    input wire                   s_sfence_valid,
    input wire [ `LVL_TID_W-1:0] s_sfence_tid,
    input wire [`LVL_ASID_W-1:0] s_sfence_asid,
    // A fence address is compared on the page number only.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `LVL_XLEN-1:0] s_sfence_vaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   s_sfence_all_asid,
    input wire                   s_sfence_all_addr,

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
    input wire [    `LVL_PPN_W-1:0] s_walkres_ppn,
    input wire [   `LVL_PGSZ_W-1:0] s_walkres_size,
    input wire [   `LVL_PERM_W-1:0] s_walkres_perm,
    input wire                      s_walkres_fault,
    input wire                      s_walkres_error,

    // wake slot 1
    output wire                      m_wk_valid,
    output wire [   `LVL_WAKE_W-1:0] m_wk_kind,
    output wire [`LVL_WAKE_ID_W-1:0] m_wk_id,
    output wire                      m_wk_err
);

  localparam ENTRIES = 48;
  localparam ENTRY_W = 6;
  localparam PORTS = 3;
  localparam TID_W = `LVL_TID_W;
  localparam XLEN = `LVL_XLEN;
  localparam OFF_W = `LVL_OFF_W;
  localparam PA_W = `LVL_PA_W;
  localparam VPN_W = `LVL_VPN_W;
  localparam PPN_W = `LVL_PPN_W;
  localparam ASID_W = `LVL_ASID_W;
  localparam PGSZ_W = `LVL_PGSZ_W;
  localparam PERM_W = `LVL_PERM_W;
  localparam MODE_W = `LVL_SATP_MODE_W;
  localparam PRIV_W = `LVL_PRIV_W;
  localparam TAG_VA_W = `LVL_PAGE_OFF_W + VPN_W;
  localparam PAGE_W = PA_W - `LVL_PAGE_OFF_W;
  localparam integer THREAD_LAST = THREADS - 1;
  localparam [TID_W-1:0] TID_MASK = THREAD_LAST[TID_W-1:0];

  // Payload row of an entry
  localparam ROW_W = 64;
  localparam PAY_PPN = 0;
  localparam PAY_PERM = PAY_PPN + PPN_W;
  localparam PAY_SIZE = PAY_PERM + PERM_W;
  localparam PAY_PF = PAY_SIZE + PGSZ_W;
  localparam PAY_AF = PAY_PF + 1;
  localparam PAYLOAD_W = PAY_AF + 1;

  // ENTRY TAGS
  reg     [       ENTRIES-1:0] valid_reg;
  reg     [ ENTRIES*TID_W-1:0] tid_reg;
  reg     [ENTRIES*ASID_W-1:0] asid_reg;
  reg     [       ENTRIES-1:0] global_reg;
  reg     [ ENTRIES*VPN_W-1:0] vpn_reg;
  reg     [ENTRIES*PGSZ_W-1:0] size_reg;
  reg     [       ENTRIES-1:0] fault_reg;  // walk returned a page or access fault
  reg     [       ENTRY_W-1:0] victim_ptr_reg;

  // FILL FROM THE MISS QUEUE
  wire                         fill_valid;
  wire    [         TID_W-1:0] fill_tid;
  wire    [         VPN_W-1:0] fill_vpn;
  wire    [        ASID_W-1:0] fill_asid;
  wire                         fill_faulty = s_walkres_fault | s_walkres_error;
  wire    [        PGSZ_W-1:0] fill_size = fill_faulty ? `LVL_PGSZ_4K : s_walkres_size;
  wire                         fill_global = s_walkres_perm[`LVL_PERM_G] & ~fill_faulty;

  // Replacement takes the lowest invalid entry, else the round-robin pointer.
  reg     [       ENTRY_W-1:0] victim;
  reg                          victim_free;
  integer                      e;

  always @(*) begin
    victim = victim_ptr_reg;
    victim_free = 1'b0;
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!valid_reg[e]) begin
        victim = e[ENTRY_W-1:0];
        victim_free = 1'b1;
      end
    end
  end

  wire [ENTRIES-1:0] fill_write = fill_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << victim) : {ENTRIES{1'b0}};

  wire [PAYLOAD_W-1:0] fill_payload = {
    s_walkres_error, s_walkres_fault & ~s_walkres_error, fill_size, s_walkres_perm, s_walkres_ppn
  };

  // OVERLAP
  // A fill removes every entry of its thread that covers part of the new
  // page under the same ASID or a global one. The lookup returns a single
  // encoded entry, so two matching entries must never coexist.
  localparam LEVEL_W = 9;
  reg [ENTRIES-1:0] overlap_kill;
  reg [VPN_W-1:0] entry_vpn;
  reg [PGSZ_W-1:0] entry_size;
  reg same_low;
  reg same_mid;
  reg same_high;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_vpn = vpn_reg[e*VPN_W+:VPN_W];
      entry_size = size_reg[e*PGSZ_W+:PGSZ_W];
      same_high = entry_vpn[VPN_W-1:2*LEVEL_W] == fill_vpn[VPN_W-1:2*LEVEL_W];
      same_mid = entry_vpn[2*LEVEL_W-1:LEVEL_W] == fill_vpn[2*LEVEL_W-1:LEVEL_W]
          || entry_size == `LVL_PGSZ_1G || fill_size == `LVL_PGSZ_1G;
      same_low = entry_vpn[LEVEL_W-1:0] == fill_vpn[LEVEL_W-1:0]
          || entry_size != `LVL_PGSZ_4K || fill_size != `LVL_PGSZ_4K;
      overlap_kill[e] = fill_valid && valid_reg[e] && tid_reg[e*TID_W+:TID_W] == fill_tid
          && (global_reg[e] || fill_global || asid_reg[e*ASID_W+:ASID_W] == fill_asid)
          && same_high && same_mid && same_low;
    end
  end

  // SFENCE.VMA
  // Entries that hold a walk fault go with any fence of their thread.
  wire [ENTRIES-1:0] fence_page;

  lvl_dtlb_match #(
      .ENTRIES(ENTRIES)
  ) u_fence_match (
      .s_base  (s_sfence_vaddr[TAG_VA_W-1:0]),
      .s_offset({OFF_W{1'b0}}),
      .s_vpn   (vpn_reg),
      .s_size  (size_reg),
      .m_match (fence_page)
  );

  reg [ENTRIES-1:0] fence_kill;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      fence_kill[e] = s_sfence_valid && valid_reg[e] && tid_reg[e*TID_W+:TID_W] == s_sfence_tid
          && (fault_reg[e]
              || ((s_sfence_all_asid || (!global_reg[e] && asid_reg[e*ASID_W+:ASID_W] == s_sfence_asid))
                  && (s_sfence_all_addr || fence_page[e])));
    end
  end

  // LS0 MATCH
  reg  [        PORTS-1:0] ls1_valid_reg;
  reg  [  PORTS*TID_W-1:0] ls1_tid_reg;
  wire [PORTS*ENTRIES-1:0] page_match;
  wire [        PORTS-1:0] fill_page_match;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      lvl_dtlb_match #(
          .ENTRIES(ENTRIES)
      ) u_match (
          .s_base  (s_tlbq_base[p*XLEN+:TAG_VA_W]),
          .s_offset(s_tlbq_offset[p*OFF_W+:OFF_W]),
          .s_vpn   (vpn_reg),
          .s_size  (size_reg),
          .m_match (page_match[p*ENTRIES+:ENTRIES])
      );

      // the entry being written this cycle, compared with its new tag
      lvl_dtlb_match #(
          .ENTRIES(1)
      ) u_fill_match (
          .s_base  (s_tlbq_base[p*XLEN+:TAG_VA_W]),
          .s_offset(s_tlbq_offset[p*OFF_W+:OFF_W]),
          .s_vpn   (fill_vpn),
          .s_size  (fill_size),
          .m_match (fill_page_match[p])
      );
    end
  endgenerate

  // ASID CHECK
  // Each entry is checked against the current ASID of its own thread, from
  // registers and context inputs alone. A lookup that matches the entry's
  // thread then needs no ASID select after its thread ID arrives.
  reg [ENTRIES-1:0] asid_ok;
  reg [TID_W-1:0] owner;
  reg fill_asid_ok;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      owner = tid_reg[e*TID_W+:TID_W] & TID_MASK;
      asid_ok[e] = global_reg[e] || asid_reg[e*ASID_W+:ASID_W] == s_satp_asid[owner*ASID_W+:ASID_W];
    end
    owner = fill_tid & TID_MASK;
    fill_asid_ok = fill_global || fill_asid == s_satp_asid[owner*ASID_W+:ASID_W];
  end

  reg [TID_W-1:0] look_tid;
  reg [ASID_W-1:0] look_asid;
  reg [ENTRIES-1:0] keep_match;
  reg [THREADS-1:0] thread_hit;
  reg [THREADS-1:0] thread_fenced;
  reg [PORTS-1:0] read_fenced;
  reg [PORTS-1:0] read_evicted;
  reg [THREADS*ENTRY_W-1:0] thread_entry;
  reg [PORTS-1:0] fill_hit;
  reg [PORTS-1:0] read_hit;
  reg [PORTS*ENTRY_W-1:0] read_entry;
  reg [PORTS-1:0] look_translate;
  reg [PORTS*MODE_W-1:0] look_mode;
  reg [PORTS*PRIV_W-1:0] look_priv;
  reg [PORTS-1:0] look_sum;
  reg [PORTS-1:0] look_mxr;
  reg [PORTS*ASID_W-1:0] look_asids;
  reg [PORTS*PPN_W-1:0] look_root;
  integer port;
  integer t;

  // A fence or fill at the end of this cycle changes the entries that LS1
  // would read. They stay out of the encoder, because the walker response
  // and the fence arrive late, and turn the registered hit off instead: a
  // fenced entry, and the old content of the victim row, which is read on
  // its write edge. A lookup that hits the new entry takes the fill payload
  // from a register in LS1.
  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      look_tid = s_tlbq_tid[port*TID_W+:TID_W] & TID_MASK;
      look_asid = s_satp_asid[look_tid*ASID_W+:ASID_W];
      fill_hit[port] = fill_valid && fill_asid_ok && fill_page_match[port]
          && fill_tid == s_tlbq_tid[port*TID_W+:TID_W];

      // encoder, one per thread
      // The lookup's thread ID comes late from the LQ read, so the match of
      // every thread is encoded ahead of it and the ID only selects a result.
      for (t = 0; t < THREADS; t = t + 1) begin
        for (e = 0; e < ENTRIES; e = e + 1) begin
          keep_match[e] = valid_reg[e] && asid_ok[e] && page_match[port*ENTRIES+e]
              && tid_reg[e*TID_W+:TID_W] == t[TID_W-1:0];
        end
        thread_hit[t] = |keep_match;
        thread_fenced[t] = |(keep_match & fence_kill);
        thread_entry[t*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        for (e = 0; e < ENTRIES; e = e + 1) begin
          if (keep_match[e]) begin
            thread_entry[t*ENTRY_W+:ENTRY_W] = thread_entry[t*ENTRY_W+:ENTRY_W] | e[ENTRY_W-1:0];
          end
        end
      end
      read_hit[port] = 1'b0;
      read_fenced[port] = 1'b0;
      read_entry[port*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      for (t = 0; t < THREADS; t = t + 1) begin
        if (look_tid == t[TID_W-1:0]) begin
          read_hit[port] = thread_hit[t];
          read_fenced[port] = thread_fenced[t];
          read_entry[port*ENTRY_W+:ENTRY_W] = thread_entry[t*ENTRY_W+:ENTRY_W];
        end
      end
      read_evicted[port] = fill_valid && read_entry[port*ENTRY_W+:ENTRY_W] == victim;

      // thread context, taken in LS0 so that LS1 decodes no thread
      look_mode[port*MODE_W+:MODE_W] = s_satp_mode[look_tid*MODE_W+:MODE_W];
      look_priv[port*PRIV_W+:PRIV_W] = s_priv[look_tid*PRIV_W+:PRIV_W];
      look_asids[port*ASID_W+:ASID_W] = look_asid;
      look_root[port*PPN_W+:PPN_W] = s_satp_ppn[look_tid*PPN_W+:PPN_W];
      look_sum[port] = 1'b0;
      look_mxr[port] = 1'b0;
      for (t = 0; t < THREADS; t = t + 1) begin
        if (look_tid == t[TID_W-1:0]) begin
          look_sum[port] = s_sum[t];
          look_mxr[port] = s_mxr[t];
        end
      end
      look_translate[port] = look_priv[port*PRIV_W+:PRIV_W] !=
      `LVL_PRIV_M
      && (look_mode[port*MODE_W+:MODE_W] ==
      `LVL_SATP_SV39
      || look_mode[port*MODE_W+:MODE_W] == `LVL_SATP_SV48);
    end
  end

  // PAYLOAD MACROS
  wire [PORTS*ROW_W-1:0] row_data;

  // A port reads on every lookup, so the read enable waits for no match. A
  // row that is read on its write edge is never used.
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_payload
      lvl_ram_2p #(
          .DEPTH (ENTRIES),
          .WIDTH (ROW_W),
          .MACRO (1),
          .ADDR_W(ENTRY_W)
      ) u_payload (
          .clk    (clk),
          .wr_en  (fill_valid),
          .wr_addr(victim),
          .wr_data({{(ROW_W - PAYLOAD_W) {1'b0}}, fill_payload}),
          .rd_en  (s_tlbq_valid[p]),
          .rd_addr(read_entry[p*ENTRY_W+:ENTRY_W]),
          .rd_data(row_data[p*ROW_W+:ROW_W])
      );
    end
  endgenerate

  reg [PORTS-1:0] hit_reg;
  reg [PORTS-1:0] bypass_reg;
  reg [PAYLOAD_W-1:0] fill_payload_reg;

  always @(posedge clk) begin
    if (rst) begin
      hit_reg <= {PORTS{1'b0}};
      bypass_reg <= {PORTS{1'b0}};
    end else begin
      hit_reg <= s_tlbq_valid & ((read_hit & ~read_fenced & ~read_evicted) | fill_hit);
      bypass_reg <= s_tlbq_valid & fill_hit;
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      fill_payload_reg <= fill_payload;
    end
  end

  reg [PORTS-1:0] ls1_translate_reg;
  reg [PORTS*MODE_W-1:0] ls1_mode_reg;
  reg [PORTS*PRIV_W-1:0] ls1_priv_reg;
  reg [PORTS-1:0] ls1_sum_reg;
  reg [PORTS-1:0] ls1_mxr_reg;
  reg [PORTS*ASID_W-1:0] ls1_asid_reg;
  reg [PORTS*PPN_W-1:0] ls1_root_reg;

  always @(posedge clk) begin
    if (rst) begin
      ls1_valid_reg <= {PORTS{1'b0}};
    end else begin
      ls1_valid_reg <= s_tlbq_valid;
    end
  end

  always @(posedge clk) begin
    ls1_tid_reg <= s_tlbq_tid;
    ls1_translate_reg <= look_translate;
    ls1_mode_reg <= look_mode;
    ls1_priv_reg <= look_priv;
    ls1_sum_reg <= look_sum;
    ls1_mxr_reg <= look_mxr;
    ls1_asid_reg <= look_asids;
    ls1_root_reg <= look_root;
  end

  // LS1 SELECT AND CHECK
  reg [PORTS-1:0] miss_request;
  reg [PORTS*VPN_W-1:0] miss_vpn;

  reg [MODE_W-1:0] mode;
  reg [PRIV_W-1:0] priv;
  reg sum;
  reg mxr;
  reg translate;
  reg canonical;
  reg [XLEN-1:0] va;
  reg hit;
  reg [PAYLOAD_W-1:0] payload;
  reg [PPN_W-1:0] ppn;
  reg [PAGE_W-1:0] page;
  // G took effect at the fill and is not checked on a hit.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PERM_W-1:0] perm;
  /* verilator lint_on UNUSEDSIGNAL */
  reg walk_pf;
  reg walk_af;
  reg grant;
  reg [PA_W-1:0] pa;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      mode = ls1_mode_reg[port*MODE_W+:MODE_W];
      priv = ls1_priv_reg[port*PRIV_W+:PRIV_W];
      sum = ls1_sum_reg[port];
      mxr = ls1_mxr_reg[port];
      translate = ls1_translate_reg[port];
      va = s_tlbq_va[port*XLEN+:XLEN];
      canonical = (mode == `LVL_SATP_SV39) ? (&va[XLEN-1:38] || ~|va[XLEN-1:38])
                                           : (&va[XLEN-1:47] || ~|va[XLEN-1:47]);

      // payload of the hit entry
      // Rows that were never written after reset hold X, so a miss reads
      // zero instead of the macro output.
      hit = hit_reg[port];
      if (!hit) begin
        payload = {PAYLOAD_W{1'b0}};
      end else if (bypass_reg[port]) begin
        payload = fill_payload_reg;
      end else begin
        payload = row_data[port*ROW_W+:PAYLOAD_W];
      end
      ppn = payload[PAY_PPN+:PPN_W];
      perm = payload[PAY_PERM+:PERM_W];
      walk_pf = payload[PAY_PF];
      walk_af = payload[PAY_AF];

      // page merge
      case (payload[PAY_SIZE+:PGSZ_W])
        `LVL_PGSZ_1G: page = {ppn[PPN_W-1:18], va[29:`LVL_PAGE_OFF_W]};
        `LVL_PGSZ_2M: page = {ppn[PPN_W-1:9], va[20:`LVL_PAGE_OFF_W]};
        default:      page = ppn;
      endcase
      pa = {page, va[`LVL_PAGE_OFF_W-1:0]};

      // permission
      grant = perm[`LVL_PERM_A]
          && (s_tlbq_store[port] ? (perm[`LVL_PERM_W_BIT] && perm[`LVL_PERM_D])
                                 : (perm[`LVL_PERM_R] || (perm[`LVL_PERM_X] && mxr)))
          && (priv == `LVL_PRIV_U ? perm[`LVL_PERM_U] : (!perm[`LVL_PERM_U] || sum));

      if (!translate) begin
        m_tlbr_hit[port] = ls1_valid_reg[port];
        m_tlbr_miss[port] = 1'b0;
        m_tlbr_pa[port*PA_W+:PA_W] = va[PA_W-1:0];
        m_tlbr_pf[port] = 1'b0;
        m_tlbr_af[port] = |va[XLEN-1:PA_W];
        m_tlbr_pgsz[port*PGSZ_W+:PGSZ_W] = `LVL_PGSZ_4K;
      end else begin
        m_tlbr_hit[port] = ls1_valid_reg[port] && (hit || !canonical);
        m_tlbr_miss[port] = ls1_valid_reg[port] && !hit && canonical;
        m_tlbr_pa[port*PA_W+:PA_W] = pa;
        m_tlbr_pf[port] = !canonical || (hit && !walk_af && (walk_pf || !grant));
        m_tlbr_af[port] = canonical && hit && walk_af;
        m_tlbr_pgsz[port*PGSZ_W+:PGSZ_W] = payload[PAY_SIZE+:PGSZ_W];
      end

      miss_request[port] = m_tlbr_miss[port] && !s_tlbq_kill[port];
      miss_vpn[port*VPN_W+:VPN_W] = va[TAG_VA_W-1:`LVL_PAGE_OFF_W];

    end
  end

  // MISS QUEUE
  wire [PORTS-1:0] mq_full;

  lvl_dtlb_mq #(
      .PORTS(PORTS)
  ) u_mq (
      .clk            (clk),
      .rst            (rst),
      .s_miss_valid   (miss_request),
      .s_miss_tid     (ls1_tid_reg),
      .s_miss_vpn     (miss_vpn),
      .s_miss_asid    (ls1_asid_reg),
      .s_miss_mode    (ls1_mode_reg),
      .s_miss_root    (ls1_root_reg),
      .m_miss_id      (m_tlbr_walk_id),
      .m_miss_full    (mq_full),
      .s_cancel_valid (s_sfence_valid),
      .s_cancel_tid   (s_sfence_tid),
      .m_walk_valid   (m_walk_valid),
      .m_walk_id      (m_walk_id),
      .m_walk_tid     (m_walk_tid),
      .m_walk_vpn     (m_walk_vpn),
      .m_walk_mode    (m_walk_mode),
      .m_walk_asid    (m_walk_asid),
      .m_walk_root    (m_walk_root),
      .s_walk_ready   (s_walk_ready),
      .s_walkres_valid(s_walkres_valid),
      .s_walkres_id   (s_walkres_id),
      .m_fill_valid   (fill_valid),
      .m_fill_tid     (fill_tid),
      .m_fill_vpn     (fill_vpn),
      .m_fill_asid    (fill_asid),
      .m_wk_valid     (m_wk_valid),
      .m_wk_kind      (m_wk_kind),
      .m_wk_id        (m_wk_id),
      .m_wk_err       (m_wk_err)
  );

  always @(*) begin
    m_tlbr_mq_full = mq_full & m_tlbr_miss;
  end

  // ENTRY UPDATE
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      victim_ptr_reg <= {ENTRY_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~fence_kill & ~overlap_kill) | fill_write;
      if (fill_valid && !victim_free) begin
        victim_ptr_reg <= (victim_ptr_reg == ENTRIES - 1) ? {ENTRY_W{1'b0}} : victim_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (fill_write[e]) begin
        tid_reg[e*TID_W+:TID_W] <= fill_tid;
        asid_reg[e*ASID_W+:ASID_W] <= fill_asid;
        global_reg[e] <= fill_global;
        vpn_reg[e*VPN_W+:VPN_W] <= fill_vpn;
        size_reg[e*PGSZ_W+:PGSZ_W] <= fill_size;
        fault_reg[e] <= fill_faulty;
      end
    end
  end

endmodule
