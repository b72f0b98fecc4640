TESTS += fft

FFT_CASES := b2b bubbles

# The committed twiddle table is compared with its generator and the model
# with numpy first. Every case is then generated,
# played and checked, and the target fails at the end if any part failed.
test-fft:
	$(call vl_build,fft,dv/fft/tb.f,tb_fft)
	@passed=0; failed=""; \
	echo "== twiddle table against its generator"; \
	if $(PYTHON) rtl/acq/sgn_fft_twiddle_gen.py --check; then passed=$$((passed + 1)); else failed="$$failed twiddle"; fi; \
	echo "== fft model against numpy"; \
	if $(PYTHON) dv/fft/fft_model_check.py $(SEED); then passed=$$((passed + 1)); else failed="$$failed model"; fi; \
	for name in $(FFT_CASES); do \
	  dir=$(BUILD)/fft/$$name-$(SEED); \
	  echo "== fft case $$name seed $(SEED)"; \
	  if $(PYTHON) dv/fft/fft_cases.py $$name $(SEED) $$dir \
	    && $(BUILD)/fft/Vtb_fft $(VL_RUN_FLAGS) +stim=$$dir/stim.txt +out=$$dir/out.txt +seed=$(SEED) \
	    && $(PYTHON) dv/fft/fft_check.py $$dir; then \
	    passed=$$((passed + 1)); \
	  else failed="$$failed $$name"; fi; \
	done; \
	count=$$(echo $$failed | wc -w); \
	if [ -n "$$failed" ]; then echo "fft: failed parts:$$failed"; fi; \
	echo "$$passed passed, $$count failed"; \
	[ $$count -eq 0 ]
