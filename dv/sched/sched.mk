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

schedules-check:
	$(SCHED_CHECK) --planted $(SCHED_OUT)/sched_*.hex
