# Protocol models, run by `make model` outside CI

MODEL_DIR   := model
MODEL_BUILD := build/model
MODELS      := lbs_fabric lbs_reasm_pipe
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model

model: $(MODELS:%=$(MODEL_BUILD)/%.ok)

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	rumur --deadlock-detection off --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A model that finds an error or runs past five minutes fails.
$(MODEL_BUILD)/%.ok: $(MODEL_BUILD)/%.bin
	timeout 300 ./$< > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	grep -A3 '^State Space Explored' $(MODEL_BUILD)/$*.log; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  echo "$* FAILED, see $(MODEL_BUILD)/$*.log"; exit 1; fi
	@touch $@
