# ==============================================================================
# model.mk : Murphi model checks of the SAU and the L2
# ==============================================================================
#
# Included from the top Makefile, with paths from the repository root. Not run
# in CI. Each check generates the verifier with rumur, builds it and runs it,
# and fails on any reported error or when it does not finish in time.

MURPHI_DIR     := dv/murphi
MURPHI_BUILD   := $(BUILD)/murphi
RUMUR          ?= rumur
MURPHI_CC      ?= cc
MURPHI_CFLAGS  := -O2 -mcx16
MURPHI_LIBS    := -lpthread
MURPHI_TIMEOUT := 300
# Verifier threads, where 0 takes every hardware thread of the machine
MURPHI_THREADS ?= 0
MURPHI_EXTRA   ?=

# ------------------------------------------------------------------------------
# Checks: model file and constant overrides
# ------------------------------------------------------------------------------

MURPHI_CHECKS := protocol_one_lock protocol_two_locks pipe_one_bank pipe_late_write \
                 pipe_two_banks

protocol_one_lock_MODEL  := lock_protocol
protocol_one_lock_SET    :=
protocol_two_locks_MODEL := lock_protocol
protocol_two_locks_SET   := LOCK_COUNT=2 WITH_SUPERVISOR=false WITH_BLOCK_RESET=false
pipe_one_bank_MODEL      := lock_bank_pipe
pipe_one_bank_SET        := INSPECT_AT_WRITE=true
pipe_late_write_MODEL    := lock_bank_pipe
pipe_late_write_SET      := REQ_COUNT=2
pipe_two_banks_MODEL     := lock_bank_pipe
pipe_two_banks_SET       := REQ_COUNT=2 BANK_COUNT=2 WITH_SUPERVISOR=false

# ------------------------------------------------------------------------------
# Shared L2 checks
# ------------------------------------------------------------------------------

L2_MESSAGE_CHECKS  := l2-messages-accel l2-messages-pending l2-messages-cores
L2_PIPELINE_CHECKS := l2-pipeline-ports l2-pipeline-evict
MURPHI_CHECKS      += $(L2_MESSAGE_CHECKS) $(L2_PIPELINE_CHECKS)

l2-messages-accel_MODEL   := l2_messages
l2-messages-accel_SET     := CORE_COUNT=1 PORT_COUNT=2 TAGS=2
l2-messages-pending_MODEL := l2_messages
l2-messages-pending_SET   := CORE_COUNT=1 PORT_COUNT=2 TAGS=2 CORE_TAGS=2 CHECK_ANSWERS=false
l2-messages-cores_MODEL   := l2_messages
l2-messages-cores_SET     := PORT_COUNT=2 CHECK_ANSWERS=false
l2-pipeline-ports_MODEL   := l2_pipeline
l2-pipeline-ports_SET     := ADDR_COUNT=2 CHECK_ANSWERS=false
l2-pipeline-evict_MODEL   := l2_pipeline
l2-pipeline-evict_SET     := PORT_COUNT=1 ACCEPT_MASKS=2 CHECK_ANSWERS=false

.PHONY: model-l2 model-l2-messages model-l2-pipeline
model-l2-messages: $(L2_MESSAGE_CHECKS:%=model-%)
model-l2-pipeline: $(L2_PIPELINE_CHECKS:%=model-%)
model-l2: model-l2-messages model-l2-pipeline

# ------------------------------------------------------------------------------
# Rules
# ------------------------------------------------------------------------------

# MURPHI_EXTRA adds overrides to one check, for example to set a rule option
# back and show its counterexample. It must not name a constant that the check
# already sets.

murphi_name  = $(word 1,$(subst =, ,$(1)))
murphi_value = $(word 2,$(subst =, ,$(1)))

# An override that matches no constant fails, so a renamed constant cannot
# silently fall back to the file's own value.
define MURPHI_CHECK_RULES
.PHONY: model-$(1)
model-$(1): $(MURPHI_DIR)/$($(1)_MODEL).m
	@command -v $(RUMUR) > /dev/null || \
	  { echo "rumur not found (Debian package rumur, see make model-deps)"; exit 1; }
	@mkdir -p $(MURPHI_BUILD)
	sed -e '' $(foreach s,$($(1)_SET) $(MURPHI_EXTRA),-e 's/^\(  $(call murphi_name,$(s)) *: *\)[^;]*;/\1$(call murphi_value,$(s));/') \
	  $$< > $(MURPHI_BUILD)/$(1).m
	@for s in $($(1)_SET) $(MURPHI_EXTRA); do \
	  grep -Eq "^  $$$${s%%=*} *: *$$$${s#*=};" $(MURPHI_BUILD)/$(1).m || \
	    { echo "$(1): no constant for $$$$s"; exit 1; }; \
	done
	$(RUMUR) --threads $(MURPHI_THREADS) --output $(MURPHI_BUILD)/$(1).c $(MURPHI_BUILD)/$(1).m
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $(MURPHI_BUILD)/$(1) $(MURPHI_BUILD)/$(1).c $(MURPHI_LIBS)
	@echo "$(1): checking"
	@start=$$$$(date +%s); \
	timeout $(MURPHI_TIMEOUT) $(MURPHI_BUILD)/$(1) > $(MURPHI_BUILD)/$(1).log 2>&1; \
	status=$$$$?; \
	end=$$$$(date +%s); \
	grep -E "states, .* rules fired" $(MURPHI_BUILD)/$(1).log | sed 's/^[[:space:]]*/$(1): /'; \
	echo "$(1): $$$$((end - start)) s wall clock"; \
	if [ $$$$status -eq 124 ]; then \
	  echo "$(1): did not finish in $(MURPHI_TIMEOUT) s"; exit 1; \
	fi; \
	if [ $$$$status -ne 0 ] || ! grep -q "No error found" $(MURPHI_BUILD)/$(1).log; then \
	  echo "$(1): FAILED, see $(MURPHI_BUILD)/$(1).log"; exit 1; \
	fi
endef

$(foreach c,$(MURPHI_CHECKS),$(eval $(call MURPHI_CHECK_RULES,$(c))))

.PHONY: model model-deps
model: $(MURPHI_CHECKS:%=model-%)

model-deps:
	apt-get update
	apt-get install -y rumur
