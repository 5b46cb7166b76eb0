# =============================================================================
# unit.mk : run loops shared by the unit testbenches
# =============================================================================

# Runs simulator 3 on every test:seed entry of list 5, logs under prefix 4.
# A run passes with its own PASS line for unit 1 and no FAIL or %Error, and
# is reported with label 2. Every entry runs and any failure fails the target.
define unit_seed_runs
	@status=0; for run in $(5); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(4)$$test-$$seed.log; \
	  $(3) $(VSIM_RUN) +test=$$test +seed=$$seed > $$log 2>&1; \
	  if grep -q "^PASS $(1) $$test" $$log && ! grep -q "FAIL\|%Error" $$log; then \
	    echo "PASS $(2) $$test seed $$seed"; \
	  else \
	    echo "FAIL $(2) $$test seed $$seed"; tail -n 20 $$log; status=1; \
	  fi; \
	done; exit $$status
endef

# Shell steps that run command 4 into log 3 and stop the loop on a non-zero
# exit or a log without a PASS line, naming run 2 of unit 1
unit_stop_on_fail = $(4) > $(3) 2>&1 || \
	{ tail -20 $(3); echo "FAIL $(1) $(2)"; exit 1; }; \
	grep -q '^PASS' $(3) || { tail -20 $(3); echo "FAIL $(1) $(2)"; exit 1; }
