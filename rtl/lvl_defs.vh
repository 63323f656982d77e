// Shared widths, encodings and field layouts of the load-store unit.
`ifndef LVL_DEFS_VH
`define LVL_DEFS_VH

// IDENTIFIERS
`define LVL_TID_W 2
`define LVL_MAX_THREADS 4
`define LVL_ROB_W 8
`define LVL_LQ_ID_W 7
`define LVL_SQ_ID_W 6
`define LVL_SQ_POS_W 7  // wrap bit and entry index
`define LVL_MSHR_ID_W 4
`define LVL_WB_ENTRIES 4
`define LVL_WB_ID_W 2
`define LVL_WALK_ID_W 2
`define LVL_L2_ID_W 4
`define LVL_PCH_W 8  // PC hash from dispatch
`define LVL_SSID_W 7  // store-set ID
`define LVL_DISP_W 4  // micro-ops per dispatch or commit group
`define LVL_DISP_CNT_W 3

// ADDRESSES
`define LVL_XLEN 64
`define LVL_VA_W 64
`define LVL_PA_W 56
`define LVL_OFF_W 12  // issue-port immediate
`define LVL_PAGE_OFF_W 12
`define LVL_PPN_W 44
`define LVL_VPN_W 36  // VA[47:12], Sv48
`define LVL_ASID_W 16
`define LVL_WORD_W 53  // PA[55:3]
`define LVL_LINE_W 50  // PA[55:6]
`define LVL_LINE_OFF_W 6
`define LVL_MASK_W 8  // byte mask within an 8-byte word
`define LVL_DATA_W 64
`define LVL_VADDR_IDX_W 9  // VA[11:3], the SQ CAM key

// L1D GEOMETRY
`define LVL_SETS 64
`define LVL_SET_W 6
`define LVL_WAYS 8
`define LVL_WAY_W 3
`define LVL_TAG_W 44  // PA[55:12]
`define LVL_BANKS 8
`define LVL_BANK_W 3
`define LVL_HALVES 16  // 32-bit bank halves
`define LVL_BANK_ADDR_W 9  // {way, set}
`define LVL_BEAT_W 256
`define LVL_PLRU_W 7

// MICRO-OP CLASS
`define LVL_OP_W 3
`define LVL_OP_LOAD 3'd0
`define LVL_OP_STORE 3'd1
`define LVL_OP_LR 3'd2
`define LVL_OP_SC 3'd3
`define LVL_OP_AMO 3'd4
`define LVL_OP_FENCE 3'd5

// ACCESS SIZE
`define LVL_SIZE_W 2
`define LVL_SIZE_B 2'd0
`define LVL_SIZE_H 2'd1
`define LVL_SIZE_W32 2'd2
`define LVL_SIZE_D 2'd3

// AMO FUNCTION
`define LVL_AMO_W 4
`define LVL_AMO_SWAP 4'd0
`define LVL_AMO_ADD 4'd1
`define LVL_AMO_XOR 4'd2
`define LVL_AMO_AND 4'd3
`define LVL_AMO_OR 4'd4
`define LVL_AMO_MIN 4'd5
`define LVL_AMO_MAX 4'd6
`define LVL_AMO_MINU 4'd7
`define LVL_AMO_MAXU 4'd8

// EXCEPTION CAUSE (RISC-V mcause codes)
`define LVL_EXC_W 5
`define LVL_EXC_LD_MISALIGN 5'd4
`define LVL_EXC_LD_ACCESS 5'd5
`define LVL_EXC_ST_MISALIGN 5'd6
`define LVL_EXC_ST_ACCESS 5'd7
`define LVL_EXC_LD_PAGE 5'd13
`define LVL_EXC_ST_PAGE 5'd15

// LINE STATE
`define LVL_MESI_W 2
`define LVL_MESI_I 2'd0
`define LVL_MESI_S 2'd1
`define LVL_MESI_E 2'd2
`define LVL_MESI_M 2'd3

// LOAD WAIT REASON
`define LVL_WAIT_W 4
`define LVL_WAIT_NONE 4'd0  // ready for the replay picker
`define LVL_WAIT_TLB 4'd1  // walk ID
`define LVL_WAIT_TLB_ANY 4'd2  // miss queue full: any walk completion
`define LVL_WAIT_MISS 4'd3  // MSHR ID
`define LVL_WAIT_MSHR_FULL 4'd4  // handed an MSHR by the miss pipe
`define LVL_WAIT_ST_DATA 4'd5  // SQ position, store-data write
`define LVL_WAIT_ST_DRAIN 4'd6  // SQ position, head passes it (overlap, split store, AMO, SC, fence)
`define LVL_WAIT_ST_ADDR 4'd7  // SQ position, predicted store's address executes
`define LVL_WAIT_TURN 4'd8  // non-speculative turn
`define LVL_WAIT_WB 4'd9  // writeback entry ID, PutAck
`define LVL_WAIT_LOCK 4'd10  // line unlock
`define LVL_WAIT_PAIR 4'd11  // split load, ready for paired issue
`define LVL_WAIT_MAINT 4'd12  // end of any maintenance group
`define LVL_WAIT_REPAIR 4'd13  // end of any tag repair
`define LVL_WAIT_DONE 4'd15  // performed, or finished with an exception

// WAKE EVENT KIND
`define LVL_WAKE_W 3
`define LVL_WAKE_WALK 3'd0  // id: walk ID
`define LVL_WAKE_FILL 3'd1  // id: MSHR ID
`define LVL_WAKE_MSHR_FREE 3'd2
`define LVL_WAKE_ST_DATA 3'd3  // id: SQ position
`define LVL_WAKE_ST_ADDR 3'd4  // id: SQ position
`define LVL_WAKE_PUT_ACK 3'd5  // id: writeback entry ID
`define LVL_WAKE_UNLOCK 3'd6
`define LVL_WAKE_ID_W 7

// L2 REQUEST CHANNEL
`define LVL_L2REQ_W 3
`define LVL_L2REQ_GETS 3'd0
`define LVL_L2REQ_GETM 3'd1
`define LVL_L2REQ_PUTM 3'd2
`define LVL_L2REQ_UC_RD 3'd3
`define LVL_L2REQ_UC_WR 3'd4
`define LVL_L2REQ_PROBE_ACK 3'd5
`define LVL_L2REQ_PROBE_ACK_DATA 3'd6
`define LVL_L2REQ_GRANT_ACK 3'd7
`define LVL_L2_CLASSES 2
`define LVL_L2_CLASS_REQ 0
`define LVL_L2_CLASS_ACK 1

// L2 RESPONSE CHANNEL
`define LVL_L2RSP_W 2
`define LVL_L2RSP_GRANT 2'd0
`define LVL_L2RSP_PUT_ACK 2'd1
`define LVL_L2RSP_UC_RD 2'd2
`define LVL_L2RSP_UC_WR 2'd3
`define LVL_GRANT_SHARED 1'b0
`define LVL_GRANT_UNIQUE 1'b1

// L2 PROBE CHANNEL
`define LVL_PROBE_TO_I 1'b0
`define LVL_PROBE_TO_S 1'b1
`define LVL_PROBE_CREDITS 2

// TRANSLATION
`define LVL_SATP_MODE_W 4
`define LVL_SATP_BARE 4'd0
`define LVL_SATP_SV39 4'd8
`define LVL_SATP_SV48 4'd9
`define LVL_PRIV_W 2
`define LVL_PRIV_U 2'd0
`define LVL_PRIV_S 2'd1
`define LVL_PRIV_M 2'd3
`define LVL_PGSZ_W 2
`define LVL_PGSZ_4K 2'd0
`define LVL_PGSZ_2M 2'd1
`define LVL_PGSZ_1G 2'd2
`define LVL_PERM_W 7  // {D, A, G, U, X, W, R}
`define LVL_PERM_R 0
`define LVL_PERM_W_BIT 1
`define LVL_PERM_X 2
`define LVL_PERM_U 3
`define LVL_PERM_G 4
`define LVL_PERM_A 5
`define LVL_PERM_D 6

// REGISTER PORT
`define LVL_CSR_ADDR_W 8

// INTERVAL CONTROLLER
`define LVL_LQ_GUARANTEE 8
// Builds with fewer than eight LQ entries per thread guarantee an equal split.
`define LVL_LQ_GUARANTEE_OF(entries, threads) \
  (((entries) / (threads) < `LVL_LQ_GUARANTEE) ? (entries) / (threads) : `LVL_LQ_GUARANTEE)
`define LVL_SHARE_INTERVAL 1024
`define LVL_MDP_CLEAR_DEFAULT 65536

// PREFETCH
`define LVL_PF_CTRL_W 8  // PF_CTRL byte of one thread
`define LVL_PF_STRIDE_BIT 0
`define LVL_PF_NEXT_BIT 1
`define LVL_PF_DIST_LSB 4
`define LVL_PF_DIST_W 4
`define LVL_PF_RSV_LSB 32
`define LVL_PF_RSV_W 4
`define LVL_PF_TABLE 8  // stride entries per thread
`define LVL_PF_IDX_W 3  // PC hash [2:0]
`define LVL_PF_TAG_W 5  // PC hash [7:3]
`define LVL_PF_STRIDE_W 13  // signed, under 4 KiB
`define LVL_PF_QUEUE 4  // requests per thread
`define LVL_PF_COUNT_W 3

// DATA CODE
`define LVL_HALF_W 32
`define LVL_CHECK_W 7
`define LVL_CODE_W 39  // {check bits, data} of one half
`define LVL_SYND_W 7
`define LVL_SYND_POISON 7'h7F
`define LVL_ECC_MASK0 32'h0894_965B
`define LVL_ECC_MASK1 32'h1129_2AAD
`define LVL_ECC_MASK2 32'h224E_4D36
`define LVL_ECC_MASK3 32'h4470_71C7
`define LVL_ECC_MASK4 32'h8783_81F8
`define LVL_ECC_MASK5 32'hF803_FE00
`define LVL_ECC_MASK6 32'hFFFC_0000
`define LVL_HALF_IDX_W 4  // PA[5:2]
`define LVL_BANK_HALVES 2
`define LVL_BEAT_HALVES 8

// TAG PARITY
`define LVL_TAG_WORD_W 45  // {parity, tag}
`define LVL_TAG_PARITY 44
`define LVL_TAG_COPIES 3
`define LVL_COPY_LOAD0 0  // bit of a copy mask
`define LVL_COPY_LOAD1 1
`define LVL_COPY_THIRD 2
`define LVL_WAY_SLOTS 512  // one disable flop per {set, way}, index {set, way}

// ERROR READERS, RAS_STATUS.READER
`define LVL_READER_W 3
`define LVL_READER_LOAD0 3'd0
`define LVL_READER_LOAD1 3'd1
`define LVL_READER_DRAIN 3'd2  // store group or SC
`define LVL_READER_AMO 3'd3
`define LVL_READER_VICTIM 3'd4
`define LVL_READER_PROBE 3'd5
`define LVL_READER_MISS 3'd6
`define LVL_READER_MAINT 3'd7  // lookup of a maintenance group

// ERROR EVENT KINDS, bit of RAS_STATUS.PENDING and RAS_CTRL.ENABLE
`define LVL_KIND_W 3
`define LVL_KINDS 6
`define LVL_KIND_CORRECTED 3'd0
`define LVL_KIND_REFETCHED 3'd1
`define LVL_KIND_POISONED 3'd2
`define LVL_KIND_TAG_REPAIRED 3'd3
`define LVL_KIND_WAY_RETIRED 3'd4
`define LVL_KIND_FATAL 3'd5
`define LVL_EVENTS_W 5  // events in one cycle, at most 30
`define LVL_RAS_COUNT_W 16

// MAINTENANCE GROUP OUTCOME
`define LVL_MAINT_W 2
`define LVL_MAINT_NONE 2'd0
`define LVL_MAINT_SCRUB 2'd1
`define LVL_MAINT_CLEAN 2'd2  // invalidate without a message
`define LVL_MAINT_DIRTY 2'd3  // half written poisoned

// QUEUES AND HISTORY
`define LVL_MAINT_ENTRIES 2
`define LVL_REPAIR_ENTRIES 2
`define LVL_HISTORY_ENTRIES 4
`define LVL_MAINT_URGENT 64  // cycles at the head before a group goes ahead of the drains
`define LVL_RETIRE_MAX 7  // retired ways a set can hold
`define LVL_KEEP_SLOTS 3  // ways kept out of victim choice: repair entries and the retirement

// END EVENTS, bit of the ras_end bus
`define LVL_END_W 2
`define LVL_END_MAINT 0
`define LVL_END_REPAIR 1

// ERROR REGISTERS
`define LVL_REG_RAS_STATUS 8'h60
`define LVL_REG_RAS_CTRL 8'h68
`define LVL_REG_RAS_INJECT 8'h70
`define LVL_REG_RAS_CE_COUNT 8'hC0
`define LVL_REG_RAS_UE_COUNT 8'hC8
`define LVL_STATUS_VALID 0
`define LVL_STATUS_OVERFLOW 1
`define LVL_STATUS_PENDING_LSB 8
`define LVL_STATUS_KIND_LSB 16
`define LVL_STATUS_READER_LSB 20
`define LVL_STATUS_SET_LSB 24
`define LVL_STATUS_WAY_LSB 32
`define LVL_STATUS_HALF_LSB 36
`define LVL_STATUS_SYND_LSB 40
`define LVL_STATUS_COPIES_LSB 48
`define LVL_CTRL_RESET 6'h3C
`define LVL_CTRL_FATAL 5  // reads as 1, ignores writes
`define LVL_INJECT_ARM 0
`define LVL_INJECT_TAG 1
`define LVL_INJECT_HALF_LSB 2
`define LVL_INJECT_COPY_LSB 6
`define LVL_INJECT_COPY_W 2
`define LVL_INJECT_COPY_ALL 2'd3
`define LVL_INJECT_BIT0_LSB 8
`define LVL_INJECT_BIT1_LSB 16
`define LVL_INJECT_BIT_W 6
`define LVL_INJECT_TWO 24

// ORDER OF ROB IDS
// Every ROB ID in flight in one thread lies within half the ID space.
`define LVL_ROB_YOUNGER_EQ(a, b) ((((a) - (b)) & ((1 << `LVL_ROB_W) - 1)) < (1 << (`LVL_ROB_W - 1)))

`endif
