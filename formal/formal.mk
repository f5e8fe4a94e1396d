# Formal proofs: every task listed here must end PASS
FORMAL_DIR := formal
FORMAL_OUT ?= $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 1200

# folder/script:task
FORMAL_TASKS := \
  ctl_queues/ctl_queues.sby:bmc \
  ctl_queues/ctl_queues.sby:cover \
  ctl_coef/ctl_coef.sby:prove \
  ctl_coef/ctl_coef.sby:cover \
  ctl_kill/ctl_kill.sby:bmc \
  ctl_kill/ctl_kill.sby:cover \
  fft_ring/fft_ring.sby:bmc \
  fft_ring/fft_ring.sby:cover \
  fifo_ram/fifo_ram.sby:prove_d5 \
  fifo_ram/fifo_ram.sby:prove_d6 \
  fifo_ram/fifo_ram.sby:prove_d3 \
  fifo_ram/fifo_ram.sby:prove_d2 \
  fifo_ram/fifo_ram.sby:cover \
  deint_pool/deint_pool.sby:bmc \
  deint_pool/deint_pool.sby:cover \
  soft_order/soft_order.sby:prove \
  soft_order/soft_order.sby:cover \
  mul/mul.sby:bmc_s6_s6 \
  mul/mul.sby:bmc_s7_u5

.PHONY: formal

formal:
	@failed=0; \
	for t in $(FORMAL_TASKS); do \
	  script=$${t%%:*}; task=$${t##*:}; \
	  name=$$(basename $$script .sby)_$$task; \
	  out=$(FORMAL_OUT)/$$name; \
	  ( cd $(FORMAL_DIR)/$$(dirname $$script) && \
	    timeout $(FORMAL_TIMEOUT) sby -f -d $$out $$(basename $$script) $$task > /dev/null 2>&1 ); \
	  if grep -q 'DONE (PASS' $$out/logfile.txt 2> /dev/null; then \
	    echo "PASS  $$name"; \
	    $(if $(filter 1,$(KEEP)),:,find $$out -mindepth 1 -maxdepth 1 ! -name logfile.txt ! -name status ! -name PASS \
	      -exec rm -rf {} +); \
	  else \
	    echo "FAIL  $$name  ($$out/logfile.txt)"; failed=1; \
	  fi; \
	done; \
	exit $$failed
