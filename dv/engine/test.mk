TESTS += engine

ENGINE_CASES := offsets late_rate rate_offset arm mem_wrap boc secondary sec_set gaps \
	markers dump_full lost_retag retag_pending reassign ca_peak rate_max snapshot \
	random:1 random:2 random:3 random:4 \
	mixed:1 mixed:2 mixed:3 mixed:4 mixed:5 mixed:6 mixed:7 mixed:8

# Every case is generated, played and checked; the target fails at the end
# if any case failed, so one failure does not hide the others.
test-engine:
	$(call vl_build,engine,dv/engine/tb.f,tb_engine)
	@passed=0; failed=""; \
	for entry in $(ENGINE_CASES); do \
	  name=$${entry%%:*}; seed=$(SEED); \
	  if [ "$$name" != "$$entry" ]; then seed=$${entry#*:}; fi; \
	  dir=$(BUILD)/engine/$$name-$$seed; \
	  echo "== engine case $$name seed $$seed"; \
	  if $(PYTHON) dv/engine/engine_cases.py $$name $$seed $$dir \
	    && $(BUILD)/engine/Vtb_engine $(VL_RUN_FLAGS) +stim=$$dir/stim.txt +log=$$dir/tb.log \
	    && $(PYTHON) dv/engine/engine_check.py $$dir; then \
	    passed=$$((passed + 1)); \
	  else failed="$$failed $$name-$$seed"; fi; \
	done; \
	count=$$(echo $$failed | wc -w); \
	if [ -n "$$failed" ]; then echo "engine: failed cases:$$failed"; fi; \
	echo "$$passed passed, $$count failed"; \
	[ $$count -eq 0 ]
