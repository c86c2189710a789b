# SymbiYosys proofs, run in parallel with a time limit each
FORMAL_PROOFS := fifo det_fifo reg_queue col col_cover dma dma_cover sched_slots \
  sched_slots_cover sched_stream sched_stream_cover
FORMAL_PROOFS += act_zero act_zero_cover
FORMAL_PROOFS += wdec_drop wdec_drop_cover
FORMAL_PROOFS += wdec_recode8 wdec_recode8_cover wdec_dense8 wdec_dense8_cover
# Gate stage, proved at H of 1 to 4 and checked to depth 32 at 1 to 64
FORMAL_PROOFS += post_gate post_gate_cover post_gate_full post_gate_full_cover
# Four jobs at most, and no more than the machine has cores. The limit guards
# against a hung proof, not a slow one: in make check the proofs share the
# cores with the tests, which can slow a proof several times over.
FORMAL_JOBS ?= $(shell n=$$(nproc); [ $$n -gt 4 ] && n=4; echo $$n)
FORMAL_TIMEOUT ?= 1800

.PHONY: formal
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) bash dv/formal/run.sh $(FORMAL_PROOFS)
