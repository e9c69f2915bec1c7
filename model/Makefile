# Completion-ring models. Each model is turned into a C verifier and run; a
# verifier exits non-zero when it finds an error.
#
#   make            both models as shipped, and the pipeline model with a
#                   3-entry CQ
#   make variants   each design variant, which must fail

RUMUR ?= rumur
CC ?= gcc
CFLAGS ?= -O2 -mcx16
OUT ?= ../build/model

MODELS := cq_msg cq_pipe
MSG_VARIANTS := VAR_MSIX_AT_AW VAR_CQE_AT_DATA_AW VAR_CONSUMED_IS_FREE VAR_FRESH_OVERTAKES
PIPE_VARIANTS := VAR_C1_HEAD VAR_NO_C1_SNOOP VAR_NO_TAIL_BYPASS VAR_NO_DB_MARK \
	VAR_PICK_SAME VAR_STALE_APPEND

.PHONY: all variants clean $(MODELS) cq_pipe_q3

all: $(MODELS) cq_pipe_q3

$(MODELS): %: $(OUT)/%
	@echo "== $@"
	@$(OUT)/$@ > $(OUT)/$@.log 2>&1; status=$$?; \
	grep -E 'error|No error|states, ' $(OUT)/$@.log | grep -v further; \
	exit $$status

$(OUT)/%: %.m
	@mkdir -p $(OUT)
	$(RUMUR) --deadlock-detection stuck --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

# the pipeline model with one more usable slot
cq_pipe_q3: cq_pipe.m
	@mkdir -p $(OUT)
	@sed 's/^  QSIZE: 2;/  QSIZE: 3;/' cq_pipe.m > $(OUT)/cq_pipe_q3.m
	@grep -q '^  QSIZE: 3;' $(OUT)/cq_pipe_q3.m || { echo "QSIZE not found in cq_pipe.m"; exit 1; }
	$(RUMUR) --deadlock-detection stuck --output $(OUT)/cq_pipe_q3.c $(OUT)/cq_pipe_q3.m
	$(CC) $(CFLAGS) -o $(OUT)/cq_pipe_q3 $(OUT)/cq_pipe_q3.c -lpthread
	@echo "== $@"
	@$(OUT)/$@ > $(OUT)/$@.log 2>&1; status=$$?; \
	grep -E 'error|No error|states, ' $(OUT)/$@.log | grep -v further; \
	exit $$status

# a variant flips one constant of the model from false to true
define VARIANT
.PHONY: $(2)-$(1)
variants: $(2)-$(1)
$(2)-$(1):
	@mkdir -p $(OUT)
	@sed 's/^  $(1): false;/  $(1): true;/' $(2).m > $(OUT)/$(2)-$(1).m
	@grep -q '^  $(1): true;' $(OUT)/$(2)-$(1).m || { echo "$(1) not found in $(2).m"; exit 1; }
	@$(RUMUR) --quiet --deadlock-detection stuck --output $(OUT)/$(2)-$(1).c $(OUT)/$(2)-$(1).m
	@$(CC) $(CFLAGS) -o $(OUT)/$(2)-$(1) $(OUT)/$(2)-$(1).c -lpthread
	@if $(OUT)/$(2)-$(1) > $(OUT)/$(2)-$(1).log 2>&1; then \
	  echo "$(2) $(1): no error found, expected a counterexample"; exit 1; \
	else \
	  echo "$(2) $(1): $$$$(grep -m1 -E 'failed|read of' $(OUT)/$(2)-$(1).log | sed 's/^[[:space:]]*//')"; \
	fi
endef
$(foreach v,$(MSG_VARIANTS),$(eval $(call VARIANT,$(v),cq_msg)))
$(foreach v,$(PIPE_VARIANTS),$(eval $(call VARIANT,$(v),cq_pipe)))

clean:
	rm -rf $(OUT)
