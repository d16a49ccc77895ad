# Frame schedules for the top-level tests

SCHED_OUT := dv/tests/cases
SCHED_GEN := python3 dv/sched/lbs_sched.py
SCHED_CHECK := python3 dv/sched/check_sched.py

# nodes:frame:pattern:excluded node (- for none)
SCHED_SETS := \
	4:4:uniform:- 4:4:diagonal:- \
	4:8:uniform:- 4:8:diagonal:- 4:16:uniform:- 4:16:diagonal:- \
	8:16:uniform:- 8:16:diagonal:- 8:32:uniform:- 8:32:diagonal:- \
	32:64:uniform:- 32:64:diagonal:- 32:320:uniform:- 32:320:diagonal:- \
	4:8:uniform:2 4:8:diagonal:2 4:16:uniform:2 4:16:diagonal:2 \
	8:16:uniform:5 8:16:diagonal:5

sched_word = $(word $(2),$(subst :, ,$(1)))
sched_args = --nodes $(call sched_word,$(1),1) --frame $(call sched_word,$(1),2) \
	--pattern $(call sched_word,$(1),3) \
	$(if $(filter -,$(call sched_word,$(1),4)),,--exclude $(call sched_word,$(1),4))

.PHONY: schedules schedules-check

schedules:
	$(foreach set,$(SCHED_SETS),$(SCHED_GEN) $(call sched_args,$(set)) --load 0.9 --seed 1 --out $(SCHED_OUT) >/dev/null &&) true
	$(SCHED_CHECK) --planted $(SCHED_OUT)/sched_*.hex

schedules-check: bvn-check cioq-check
	$(SCHED_CHECK) --planted $(SCHED_OUT)/sched_*.hex

# BvN tables, the selector's sequences and, where a top-level test reads them, the expanded
# schedules. A set is nodes:T_b:source:excluded nodes:seed:schedule, where the source is a rate
# pattern or table-<shape> for a table made for the selector alone.
BVN_GEN := python3 dv/sched/lbs_bvn.py
BVN_CHECK := python3 dv/sched/check_bvn.py

BVN_SETS := \
	4:64:uniform:-:-:sched 4:256:uniform:-:-:sched 4:256:diagonal:-:-:sched 4:2048:uniform:-:-:sched \
	4:256:uniform:2:-:sched 4:256:diagonal:2:-:sched \
	8:512:uniform:-:-:sched 8:512:diagonal:-:-:sched \
	8:512:uniform:5:-:sched 8:512:diagonal:5:-:sched \
	32:2048:uniform:-:-:sched 32:2048:diagonal:-:-:sched \
	32:65536:uniform:-:-:- 32:65536:diagonal:-:-:- 32:65536:random:-:1:- \
	32:65536:table-skewed:-:1:- 32:32768:table-skewed:-:1:- 32:65536:table-full:-:1:- \
	32:65536:table-h1024:-:1:- \
	32:65536:table-random:-:1:- 32:65536:table-random:-:2:- 32:65536:table-random:-:3:- \
	32:4096:uniform:5:-:- 32:2048:table-random:3,17,30:4:- \
	32:256:table-random:-:209:sched

bvn_word = $(word $(2),$(subst :, ,$(1)))
bvn_source = $(if $(filter table-%,$(1)),--table $(patsubst table-%,%,$(1)),--pattern $(1))
bvn_args = --nodes $(call bvn_word,$(1),1) --frame $(call bvn_word,$(1),2) \
	$(call bvn_source,$(call bvn_word,$(1),3)) \
	$(if $(filter -,$(call bvn_word,$(1),4)),,--exclude $(call bvn_word,$(1),4)) \
	$(if $(filter -,$(call bvn_word,$(1),5)),,--seed $(call bvn_word,$(1),5)) \
	$(if $(filter sched,$(call bvn_word,$(1),6)),--schedule)

.PHONY: bvn-tables bvn-check

bvn-tables:
	rm -f $(SCHED_OUT)/tbl_*bvn* $(SCHED_OUT)/seq_*bvn* $(SCHED_OUT)/sched_*bvn* $(SCHED_OUT)/psi_*bvn*
	$(foreach set,$(BVN_SETS),$(BVN_GEN) $(call bvn_args,$(set)) --out $(SCHED_OUT) &&) true
	$(BVN_CHECK) --self-test $(SCHED_OUT)/tbl_*bvn*.hex

bvn-check:
	$(BVN_CHECK) --self-test $(SCHED_OUT)/tbl_*bvn*.hex

# CIOQ mode: the scheduler's reference model and the vectors of its unit test
CIOQ_GEN := python3 dv/sched/lbs_cioq.py

.PHONY: cioq-vectors cioq-check

cioq-vectors:
	rm -f $(SCHED_OUT)/cioq_*.hex
	$(CIOQ_GEN) --out $(SCHED_OUT)

cioq-check:
	$(CIOQ_GEN) --check --out $(SCHED_OUT)
