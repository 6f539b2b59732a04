# ============================================================================
# murphi.mk : rumur models of the protocol and the slice pipeline
# ============================================================================

MODEL_DIR    := $(BUILD)/murphi
MODEL_RUN    := dv/murphi/run_model.sh $(MODEL_DIR)
MODEL_PROTO  := dv/murphi/eyd_protocol.m
MODEL_PIPE   := dv/murphi/eyd_pipeline.m

# one line, no request budget, DMA on, progress by liveness, one silent agent,
# without release
PROTO_LINE1  := -e 's/^\(  NumLines  *: \).*/\11;/' \
                -e 's/^\(  Budgeted  *: \).*/\1false;/' \
                -e 's/^\(  DmaEnable  *: \).*/\1true;/' \
                -e 's/^\(  LiveOn  *: \).*/\1true;/' \
                -e 's/^\(  MaxSilent  *: \).*/\11;/' \
                -e 's/^\(  ReleaseOn  *: \).*/\1false;/'

# three requests and one silent agent, without release
PROTO_REQ3   := -e 's/^\(  GetBudget  *: \).*/\13;/' \
                -e 's/^\(  MaxSilent  *: \).*/\11;/' \
                -e 's/^\(  ReleaseOn  *: \).*/\1false;/'

# one set recall over both lines, one silent agent, without release
PROTO_RECALL := -e 's/^\(  SetRecallOn  *: \).*/\1true;/' \
                -e 's/^\(  MaxSilent  *: \).*/\11;/' \
                -e 's/^\(  ReleaseOn  *: \).*/\1false;/'

# demonstration that must fail: fence cleared with the agent's queues not empty
PROTO_DRAIN  := -e 's/^\(  WaitRequests  *: \).*/\1false;/' \
                -e 's/^\(  WaitResponses  *: \).*/\1false;/'
DRAIN_FAILS  := second request for one line|data in an unexpected state

# demonstrations that must fail: cycle-counting bypass, bypass-only head check
PIPE_DR06    := -e 's/^\(  BypassMode *: \).*/\11;/' \
                -e 's/^\(  CheckAtP  *: \).*/\1false;/'
PIPE_HEAD    := -e 's/^\(  HeadCheck  *: \).*/\11;/'

# failures that count for each demonstration, run single-threaded so that the
# shortest counterexample is reported
DR06_FAILS   := an owned line is recorded once|old set copy written back|owner lost
HEAD_FAILS   := deadlock|miss on an owned line

# every run is made, then the target fails if any of them did
model:
	@mkdir -p $(MODEL_DIR)
	@status=0; \
	MODEL_THREADS=1 $(MODEL_RUN) protocol_2line $(MODEL_PROTO) pass || status=1; \
	$(MODEL_RUN) protocol_2line_3req $(MODEL_PROTO) pass $(PROTO_REQ3) || status=1; \
	MODEL_THREADS=1 $(MODEL_RUN) protocol_setrecall $(MODEL_PROTO) pass $(PROTO_RECALL) || status=1; \
	$(MODEL_RUN) protocol_1line $(MODEL_PROTO) pass $(PROTO_LINE1) || status=1; \
	MODEL_THREADS=1 $(MODEL_RUN) protocol_drain $(MODEL_PROTO) "$(DRAIN_FAILS)" $(PROTO_DRAIN) || status=1; \
	$(MODEL_RUN) pipeline $(MODEL_PIPE) pass || status=1; \
	MODEL_THREADS=1 $(MODEL_RUN) pipeline_dr06 $(MODEL_PIPE) "$(DR06_FAILS)" $(PIPE_DR06) || status=1; \
	MODEL_THREADS=1 $(MODEL_RUN) pipeline_head $(MODEL_PIPE) "$(HEAD_FAILS)" $(PIPE_HEAD) || status=1; \
	exit $$status
