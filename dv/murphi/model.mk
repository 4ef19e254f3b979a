# Protocol models, checked with rumur outside CI

MODEL_DIR ?= dv/murphi
MODEL_BUILD ?= build/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_TIMEOUT ?= 300

# Each run is a model file plus the constants it overrides
MODEL_RUNS := messages_dct messages_stash messages_excl messages_evict messages_copyback messages_clean messages_writes messages_cmo messages_inval messages_atomics messages_stash_ptl tag_pipe

messages_dct_src := shn_messages.m
messages_dct_set := EXCL_EN=false IO_EN=false READ_CLEAN_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_CLEAN_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_stash_src := shn_messages.m
messages_stash_set := EXCL_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_CLEAN_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_excl_src := shn_messages.m
messages_excl_set := DCT_EN=false IO_EN=false READ_SHARED_EN=false READ_CLEAN_EN=false CLEAN_UNIQUE_EN=false READ_UNIQUE_EN=false WRITE_BACK_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_CLEAN_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_evict_src := shn_messages.m
messages_evict_set := EXCL_EN=false IO_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false WRITE_BACK_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_CLEAN_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_copyback_src := shn_messages.m
messages_copyback_set := EXCL_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false CLEAN_UNIQUE_EN=false EVICT_EN=false SLC_EVICT_EN=false IO_EN=false MAKE_UNIQUE_EN=false WRITE_CLEAN_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_clean_src := shn_messages.m
messages_clean_set := DCT_EN=false EXCL_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false CLEAN_UNIQUE_EN=false WRITE_BACK_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false IO_EN=false WRITE_BACK_PTL_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_writes_src := shn_messages.m
messages_writes_set := DCT_EN=false EXCL_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false CLEAN_UNIQUE_EN=false WRITE_BACK_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false IO_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_cmo_src := shn_messages.m
messages_cmo_set := CLEAN_INVALID_EN=false DCT_EN=false EXCL_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false CLEAN_UNIQUE_EN=false WRITE_BACK_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false IO_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_inval_src := shn_messages.m
messages_inval_set := CLEAN_SHARED_EN=false DCT_EN=false EXCL_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false CLEAN_UNIQUE_EN=false WRITE_BACK_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false IO_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false ATOMIC_EN=false STASH_PTL_EN=false

messages_atomics_src := shn_messages.m
messages_atomics_set := ATOMIC_STORE_EN=false READ_SHARED_EN=false WRITE_BACK_EN=false DCT_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false CLEAN_UNIQUE_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false IO_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_CLEAN_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false STASH_PTL_EN=false

messages_stash_ptl_src := shn_messages.m
messages_stash_ptl_set := DCT_EN=false WRITE_BACK_EN=false EXCL_EN=false READ_CLEAN_EN=false READ_UNIQUE_EN=false WRITE_EVICT_EN=false EVICT_EN=false SLC_EVICT_EN=false IO_EN=false MAKE_UNIQUE_EN=false WRITE_BACK_PTL_EN=false WRITE_CLEAN_EN=false WRITE_UNIQUE_EN=false WRITE_NO_SNP_EN=false CLEAN_SHARED_EN=false CLEAN_INVALID_EN=false ATOMIC_EN=false

tag_pipe_src := shn_tag_pipe.m
tag_pipe_set :=

# Not in MODEL_RUNS: finding 18 with the victim search matching younger trackers, which must fail
tag_pipe_all_victims_src := shn_tag_pipe.m
tag_pipe_all_victims_set := VICTIM_OLDER_ONLY=false

model_sed = $(foreach s,$(1),-e 's/^  $(word 1,$(subst =, ,$(s))): .*;/  $(word 1,$(subst =, ,$(s))): $(word 2,$(subst =, ,$(s)));/')

.PHONY: model
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .ok,$(MODEL_RUNS)))
	@echo "model: all runs passed"

# A run passes only on a clean exit that reports no error; a time-out fails it
$(MODEL_BUILD)/%.ok: $(MODEL_BUILD)/%.bin
	@echo "model: checking $*"
	@rm -f $@
	@status=0; timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/$*.log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ]; then echo "model: $* ran past $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then grep -v 'states explored' $(MODEL_BUILD)/$*.log | tail -40; \
	    sed -n '/error trace for the error/,+2p' $(MODEL_BUILD)/$*.log | tail -1; echo "model: $* failed"; exit 1; fi
	@grep -q 'No error found' $(MODEL_BUILD)/$*.log || { echo "model: $* gave no verdict"; exit 1; }
	@grep -Eq '^[[:space:]]*[1-9][0-9]* states' $(MODEL_BUILD)/$*.log || { echo "model: $* explored no states"; exit 1; }
	@grep -A2 'State Space Explored' $(MODEL_BUILD)/$*.log | tail -1
	@touch $@

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	$(RUMUR) --quiet --output $@ $<

.SECONDEXPANSION:
$(MODEL_BUILD)/%.m: $(MODEL_DIR)/$$($$*_src) $(MODEL_DIR)/model.mk
	@mkdir -p $(MODEL_BUILD)
	sed -e '' $(call model_sed,$($*_set)) $< > $@.tmp
	@for kv in $($*_set); do \
	  grep -q "^  $${kv%%=*}: $${kv#*=};" $@.tmp || { echo "model: no constant $${kv%%=*} in $<"; exit 1; }; \
	done
	@mv $@.tmp $@

.PRECIOUS: $(MODEL_BUILD)/%.m $(MODEL_BUILD)/%.c $(MODEL_BUILD)/%.bin
