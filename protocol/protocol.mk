# ============================================================================
# protocol.mk
# Murphi models of the load-store unit ordering
# ============================================================================

BUILD             ?= build
PROTOCOL_BUILD     = $(BUILD)/protocol
RUMUR             ?= rumur
PROTOCOL_THREADS  ?= 8
PROTOCOL_SET_SIZE ?= 8589934592
PROTOCOL_TIMEOUT  ?= 300
PROTOCOL_RUMUR     = $(RUMUR) --threads $(PROTOCOL_THREADS) --pack-state off \
                     --set-capacity $(PROTOCOL_SET_SIZE) --deadlock-detection stuttering
PROTOCOL_CC        = cc -O2 -mcx16
PROTOCOL_MODELS   := lsu_messages lsu_pipeline

.PHONY: model model-faults $(addprefix model-,$(PROTOCOL_MODELS))

model: $(addprefix model-,$(PROTOCOL_MODELS))

# A model passes only when its checker ends with no error inside the time
# limit; a time-out, a crash or a missing summary fails it
$(addprefix model-,$(PROTOCOL_MODELS)): model-%: protocol/%.m
	@mkdir -p $(PROTOCOL_BUILD)
	$(PROTOCOL_RUMUR) $< -o $(PROTOCOL_BUILD)/$*.c
	$(PROTOCOL_CC) -o $(PROTOCOL_BUILD)/$* $(PROTOCOL_BUILD)/$*.c -lpthread
	@timeout $(PROTOCOL_TIMEOUT) $(PROTOCOL_BUILD)/$* > $(PROTOCOL_BUILD)/$*.log 2>&1; \
	  rc=$$?; grep -v '^	 thread' $(PROTOCOL_BUILD)/$*.log | grep -E 'No error|error\(s\)|states, ' ; \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(PROTOCOL_BUILD)/$*.log; then \
	    echo "FAIL model-$* (exit $$rc)"; exit 1; fi

model-faults:
	protocol/faults.sh $(PROTOCOL_BUILD)/faults "$(PROTOCOL_RUMUR)" "$(PROTOCOL_CC)" $(PROTOCOL_TIMEOUT)
