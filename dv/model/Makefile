SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

RUMUR ?= rumur
# For example --threads 2 on a shared machine; the verifier uses every core otherwise
RUMUR_FLAGS ?=
CC := gcc
CFLAGS ?= -O2 -mcx16
BUILD ?= ../../build/model
TIME_LIMIT ?= 300

# VARIANTS
# Each variant is a model source with some of its SIZES constants replaced.
# Model sizes and what each variant leaves out are described in the protocol
# specification, section "Model checking".
MSG := e2e_messages.m
PIPE := filter_pipeline.m
COMMON := LIFE=1 DRAWS_PER_TICK=2
# A lifetime of two ticks leaves one for the answer allowance, and one draw
# per tick keeps the width rule at SeqW = 3
ALLOWANCE := LIFE=2 ALLOW=1 DRAWS_PER_TICK=1

msg_writes_src := $(MSG)
msg_writes_set := $(COMMON) READS=false CRITICAL=false NET=3 PATHS=false
msg_critical_src := $(MSG)
msg_critical_set := $(COMMON) READS=false NONCRITICAL=false NET=3 PATHS=false SLOTS=1
msg_paths_src := $(MSG)
msg_paths_set := $(COMMON) READS=false CRITICAL=false NET=2 PATHS=true POISON=false SLAVE_ERRORS=false SLAVE_DEPTH=1
msg_reads_src := $(MSG)
msg_reads_set := $(COMMON) WRITES=false CRITICAL=false NET=2 PATHS=false IDEMPOTENT=true SLAVE_DEPTH=1
msg_reads_nonidem_src := $(MSG)
msg_reads_nonidem_set := $(COMMON) WRITES=false CRITICAL=false NET=2 PATHS=false IDEMPOTENT=false
msg_allow_writes_src := $(MSG)
msg_allow_writes_set := $(ALLOWANCE) READS=false CRITICAL=false NET=2 PATHS=false SLAVE_DEPTH=1
msg_allow_reads_nonidem_src := $(MSG)
msg_allow_reads_nonidem_set := $(ALLOWANCE) WRITES=false CRITICAL=false NET=2 PATHS=false IDEMPOTENT=false SLAVE_DEPTH=1 VERSIONS=0
msg_reads_paths_src := $(MSG)
msg_reads_paths_set := LIFE=1 DRAWS_PER_TICK=1 WRITES=false CRITICAL=false NET=2 PATHS=true IDEMPOTENT=true SLAVE_DEPTH=1 VERSIONS=0
msg_reads_paths_nonidem_src := $(MSG)
msg_reads_paths_nonidem_set := $(COMMON) WRITES=false CRITICAL=false NET=2 PATHS=true IDEMPOTENT=false SLAVE_DEPTH=1 VERSIONS=0
pipe_writes_src := $(PIPE)
pipe_writes_set := SRCS=1 JOBS=2 READS=false DRAIN_CHECK=false
pipe_reads_src := $(PIPE)
pipe_reads_set := SRCS=1 JOBS=2 WRITES=false IDEMPOTENT=true
pipe_reads_nonidem_src := $(PIPE)
pipe_reads_nonidem_set := SRCS=1 JOBS=2 WRITES=false IDEMPOTENT=false
pipe_sources_src := $(PIPE)
pipe_sources_set := SRCS=2 JOBS=1 WRITES=false IDEMPOTENT=true

# One sequence bit less than the width rule allows must produce an alias,
# reported by one of the ghost checks.
msg_narrow_src := $(MSG)
msg_narrow_set := $(COMMON) READS=false CRITICAL=false NET=3 PATHS=false SEQ_N=4 GSEQ_N=8 CAP=1
msg_narrow_expect := wrapped distance|of another sequence number|belongs to another sequence number

# The allowance rule must be reached: with the probe on, a late drop is an error
msg_allow_probe_src := $(MSG)
msg_allow_probe_set := $(ALLOWANCE) READS=false CRITICAL=false NET=2 PATHS=false SLAVE_DEPTH=1 LATE_PROBE=true
msg_allow_probe_expect := dropped as late

PASS_VARIANTS := msg_writes msg_critical msg_paths msg_reads msg_reads_nonidem \
  msg_allow_writes msg_allow_reads_nonidem msg_reads_paths msg_reads_paths_nonidem \
  pipe_writes pipe_reads pipe_reads_nonidem pipe_sources
FAIL_VARIANTS := msg_narrow msg_allow_probe
VARIANTS := $(PASS_VARIANTS) $(FAIL_VARIANTS)

.PHONY: all clean $(VARIANTS)
.DEFAULT_GOAL := all

all: $(VARIANTS)
	@cat $(addprefix $(BUILD)/,$(addsuffix .result,$(VARIANTS)))
	@! grep -q -v ' PASS ' $(addprefix $(BUILD)/,$(addsuffix .result,$(VARIANTS)))

$(BUILD):
	mkdir -p $@

# GENERATE AND BUILD
$(BUILD)/%.m: $(MSG) $(PIPE) Makefile | $(BUILD)
	sed $(foreach kv,$($*_set),-e 's/^  $(word 1,$(subst =, ,$(kv))): [^;]*;/  $(word 1,$(subst =, ,$(kv))): $(word 2,$(subst =, ,$(kv)));/') $($*_src) > $@
	for kv in $($*_set); do \
	  grep -q "^  $${kv%%=*}: $${kv#*=};" $@ || { echo "$*: constant $${kv%%=*} not set"; exit 1; }; \
	done

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# RUN
# A model passes when its verifier exits 0 within TIME_LIMIT seconds. A
# variant in FAIL_VARIANTS passes when its verifier reports the expected error.
$(PASS_VARIANTS): %: $(BUILD)/%.bin
	@start=$$(date +%s); rc=0; \
	timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1 || rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(BUILD)/$*.log | tail -1); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $(BUILD)/$*.log; then verdict=PASS; \
	elif [ $$rc -eq 124 ]; then verdict="FAIL (ran out after $(TIME_LIMIT) s)"; \
	else verdict="FAIL (exit $$rc, see $(BUILD)/$*.log)"; fi; \
	printf '%-20s %s states=%s time=%ss\n' $* "$$verdict" "$${states:-none}" $$secs > $(BUILD)/$*.result; \
	cat $(BUILD)/$*.result

$(FAIL_VARIANTS): %: $(BUILD)/%.bin
	@start=$$(date +%s); rc=0; \
	timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1 || rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -ne 0 ] && [ $$rc -ne 124 ] && grep -q -E '$($*_expect)' $(BUILD)/$*.log; then \
	  verdict="PASS (expected error found)"; \
	else verdict="FAIL (expected error not found, exit $$rc)"; fi; \
	printf '%-20s %s time=%ss\n' $* "$$verdict" $$secs > $(BUILD)/$*.result; \
	cat $(BUILD)/$*.result

clean:
	rm -rf $(BUILD)
