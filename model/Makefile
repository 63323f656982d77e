BUILD ?= ../build/model
RUN := ./run.sh $(abspath $(BUILD))
# the error model stops at a fatal error, which would read as a stutter
RUN_ECC := MODEL_DEADLOCK=stuck $(RUN)

# pipeline configurations, each small enough for five minutes on two cores
PIPE_MISS := USE_LOAD=1 USE_STORE=2 REQ_CREDITS=1 PROBE_CREDITS=1
PIPE_LOCK := USE_LOAD=0 USE_STORE=1 USE_AMO=2 REQ_CREDITS=1 PROBE_CREDITS=1
PIPE_LRSC := VALUES=1 USE_LOAD=0 USE_LR=1 USE_SC=1 USE_STORE=2 REQ_CREDITS=1 PROBE_CREDITS=1
PIPE_WIDE := LINES=3 WAYS=2 VALUES=1 USE_LOAD=1 USE_STORE=2 USE_PROBES=0 REQ_CREDITS=1 PROBE_CREDITS=1
PIPE_FAIR := THREADS=3 VALUES=1 USE_LOAD=3 USE_STORE=4 USE_PROBES=0 MSHRS=1 REQ_CREDITS=1 PROBE_CREDITS=1

# prefetch configurations, with two request credits so that a prefetch can issue
PIPE_PF := VALUES=1 USE_LOAD=1 USE_STORE=2 USE_PREFETCH=1 USE_GRANT_ERRORS=1 REQ_CREDITS=2 PROBE_CREDITS=1
PIPE_PF_LOAD := THREADS=1 USE_LOAD=1 USE_STORE=0 USE_PREFETCH=1 USE_GRANT_ERRORS=1 REQ_CREDITS=2 PROBE_CREDITS=1
PIPE_PF_WIDE := LINES=3 WAYS=2 VALUES=1 THREADS=1 USE_LOAD=1 USE_STORE=0 USE_PROBES=0 USE_PREFETCH=1 REQ_CREDITS=2 PROBE_CREDITS=1
PIPE_PF_CREDIT := LINES=3 WAYS=3 MSHRS=3 VALUES=1 THREADS=1 USE_LOAD=1 USE_STORE=0 USE_PROBES=0 USE_PREFETCH=1 REQ_CREDITS=2 PROBE_CREDITS=1

# error protection configurations, each a cut of the error model
ECC_CUT := THREADS=1 MSHRS=1 USE_STORE=1 FILL_GUARD=1 MAINT_AGE=1
ECC_STORE := $(ECC_CUT) WAYS=1 HALVES=1 TAG_FLIPS=0 STUCK_BITS=0 USE_STUCK_TAG=0 USE_STUCK_DATA=0 LOAD_COPIES=1
ECC_STORE_HALVES := $(ECC_CUT) WAYS=1 TAG_FLIPS=0 STUCK_BITS=0 USE_STUCK_TAG=0 USE_STUCK_DATA=0 LOAD_COPIES=1 USE_PROBES=0
ECC_TAG := $(ECC_CUT) HALVES=1 DATA_FLIPS=0 STUCK_BITS=0 USE_STUCK_TAG=0 USE_STUCK_DATA=0 USE_PROBES=0
ECC_STUCK_TAG := $(ECC_CUT) HALVES=1 TAG_FLIPS=0 DATA_FLIPS=0 USE_STUCK_DATA=0 USE_LOAD=0
ECC_STUCK_DATA := $(ECC_CUT) HALVES=1 TAG_FLIPS=0 DATA_FLIPS=1 USE_STUCK_TAG=0 USE_LOAD=0
ECC_DATA_WIDE := TAG_FLIPS=0 USE_STUCK_TAG=0 USE_STUCK_DATA=0 STUCK_BITS=0 LOAD_COPIES=1 USE_STORE=1 FILL_GUARD=1 MAINT_AGE=1

PROTO_CHECKS := proto proto_wb_until_putm proto_miss_on_writeback \
  proto_probe_passes_putm proto_probe_passes_grant proto_getm_without_data \
  proto_putm_behind_busy_line
PIPE_CHECKS := pipe_miss pipe_wide pipe_lock pipe_lrsc pipe_fair \
  pipe_grantack_at_last_beat \
  pipe_miss_on_writeback pipe_fill_not_in_cam pipe_probe_unlocked \
  pipe_snoop_misses_pipe pipe_lock_next_cycle pipe_wait_misses_wake \
  pipe_probe_frees_writeback pipe_fill_evicted_at_once \
  pipe_eviction_keeps_reservation pipe_loads_first \
  pipe_pf pipe_pf_load pipe_pf_wide \
  pipe_pf_entry_holds_miss pipe_pf_takes_allocation pipe_pf_fill_wakes_nothing \
  pipe_miss_pipe_probe_unlocked pipe_pf_credit_unsent pipe_pf_on_present_line \
  pipe_pf_takes_waiting_mshr

ECC_CHECKS := ecc_store ecc_store_halves ecc_tag ecc_stuck_tag ecc_stuck_data \
  ecc_drain_merges_poison ecc_recovery_by_state ecc_retire_reserved_way

.PHONY: all message pipeline errors $(PROTO_CHECKS) $(PIPE_CHECKS) $(ECC_CHECKS)

# each verifier uses both cores
.NOTPARALLEL:

all: message pipeline errors

message: $(PROTO_CHECKS)

pipeline: $(PIPE_CHECKS)

errors: $(ECC_CHECKS)

# MESSAGE MODEL
proto:
	$(RUN) $@ lvl_proto pass

proto_wb_until_putm:
	$(RUN) $@ lvl_proto pass WB_CHECK=1

proto_miss_on_writeback:
	$(RUN) $@ lvl_proto 'invariant "L1 copy holds the last write" failed' WB_CHECK=0

proto_probe_passes_putm:
	$(RUN) $@ lvl_proto 'other core reads a stale value' PROBE_WAITS_ON_WB=0

proto_probe_passes_grant:
	$(RUN) $@ lvl_proto 'probe between Grant and GrantAck' PROBE_AFTER_GRANTACK=0

proto_getm_without_data:
	$(RUN) $@ lvl_proto 'Grant without data for a line the L1 does not hold' GETM_ALWAYS_DATA=0

proto_putm_behind_busy_line:
	$(RUN) $@ lvl_proto 'deadlock' L2_IN_ORDER=1

# PIPELINE MODEL
pipe_miss:
	$(RUN) $@ lvl_pipe pass $(PIPE_MISS)

pipe_wide:
	$(RUN) $@ lvl_pipe pass $(PIPE_WIDE)

pipe_lock:
	$(RUN) $@ lvl_pipe pass $(PIPE_LOCK)

pipe_lrsc:
	$(RUN) $@ lvl_pipe pass $(PIPE_LRSC)

pipe_fair:
	$(RUN) $@ lvl_pipe pass $(PIPE_FAIR)

pipe_grantack_at_last_beat:
	$(RUN) $@ lvl_pipe pass $(PIPE_MISS) GRANTACK_AFTER_TAG=0

pipe_miss_on_writeback:
	$(RUN) $@ lvl_pipe 'PutM from an L1 that does not own the line' $(PIPE_WIDE) WB_CHECK=0

pipe_fill_not_in_cam:
	$(RUN) $@ lvl_pipe 'invariant "line held once" failed' $(PIPE_WIDE) FILL_CAM=0

pipe_probe_unlocked:
	$(RUN) $@ lvl_pipe 'two writes to one way in a cycle' $(PIPE_MISS) PROBE_LOCKS=0

pipe_snoop_misses_pipe:
	$(RUN) $@ lvl_pipe 'invariant "executed load is covered" failed' $(PIPE_MISS) SNOOP_PIPE=0

pipe_lock_next_cycle:
	$(RUN) $@ lvl_pipe 'other core reads a stale value' $(PIPE_MISS) LOCK_SAME_CYCLE=0

pipe_wait_misses_wake:
	$(RUN) $@ lvl_pipe 'invariant "every wait has a wake in flight" failed' $(PIPE_MISS) WAKE_BYPASS=0

pipe_probe_frees_writeback:
	$(RUN) $@ lvl_pipe 'invariant "every wait has a wake in flight" failed' $(PIPE_MISS) WB_FREE_WAKES=0

pipe_fill_evicted_at_once:
	$(RUN) $@ lvl_pipe 'liveness property "every operation, probe and writeback completes" violated' $(PIPE_MISS) USE_PROBES=0 FILL_GUARD=0

pipe_eviction_keeps_reservation:
	$(RUN) $@ lvl_pipe 'invariant "reservation implies no foreign write" failed' $(PIPE_LRSC) EVICT_CLEARS_RESV=0

pipe_loads_first:
	$(RUN) $@ lvl_pipe 'invariant "writer waits for a bounded number of load grants" failed' $(PIPE_FAIR) FAIR_WRITERS=0

# PREFETCH
pipe_pf:
	$(RUN) $@ lvl_pipe pass $(PIPE_PF)

pipe_pf_load:
	$(RUN) $@ lvl_pipe pass $(PIPE_PF_LOAD)

pipe_pf_wide:
	$(RUN) $@ lvl_pipe pass $(PIPE_PF_WIDE)

pipe_pf_entry_holds_miss:
	$(RUN) $@ lvl_pipe 'a prefetch holds a demand miss behind it' $(PIPE_PF_LOAD) PF_ENTRY_YIELDS=0

pipe_pf_takes_allocation:
	$(RUN) $@ lvl_pipe 'a prefetch holds a demand miss behind it' $(PIPE_PF_LOAD) PF_YIELDS_LS1=0

pipe_pf_fill_wakes_nothing:
	$(RUN) $@ lvl_pipe 'invariant "every wait has a wake in flight" failed' $(PIPE_PF_LOAD) PF_FILL_WAKES=0

pipe_miss_pipe_probe_unlocked:
	$(RUN) $@ lvl_pipe 'two writes to one way in a cycle' $(PIPE_PF) MISS_PROBE_LOCK=0

pipe_pf_credit_unsent:
	$(RUN) $@ lvl_pipe 'a prefetch GetS holds the credit of a demand request' $(PIPE_PF_CREDIT) PF_COUNT_UNSENT=0

pipe_pf_on_present_line:
	$(RUN) $@ lvl_pipe 'invariant "single writer" failed' $(PIPE_PF) PF_DROP_PRESENT=0

pipe_pf_takes_waiting_mshr:
	$(RUN) $@ lvl_pipe 'a prefetch takes the MSHR of a waiting op' $(PIPE_PF_WIDE) PF_DROP_WAITING=0

# ERROR PROTECTION
ecc_store:
	$(RUN_ECC) $@ lvl_ecc pass $(ECC_STORE)

ecc_store_halves:
	$(RUN_ECC) $@ lvl_ecc pass $(ECC_STORE_HALVES)

ecc_tag:
	$(RUN_ECC) $@ lvl_ecc pass $(ECC_TAG)

ecc_stuck_tag:
	$(RUN_ECC) $@ lvl_ecc pass $(ECC_STUCK_TAG)

ecc_stuck_data:
	$(RUN_ECC) $@ lvl_ecc pass $(ECC_STUCK_DATA)

ecc_drain_merges_poison:
	$(RUN_ECC) $@ lvl_ecc 'a store is merged into poison while the L2 holds the half' $(ECC_DATA_WIDE) DRAIN_RECOVERS_CLEAN=0

ecc_recovery_by_state:
	$(RUN_ECC) $@ lvl_ecc 'a half with good data is poisoned' $(ECC_DATA_WIDE) RECOVERY_READS_HALF=0

ecc_retire_reserved_way:
	$(RUN_ECC) $@ lvl_ecc 'invariant "retired way holds nothing" failed' $(ECC_TAG) RETIRE_WAITS_RESERVED=0
