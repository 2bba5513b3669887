# Equivalence proofs of waived mutants: make -C dv/mutants/equiv m10

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/mutants/equiv

.PHONY: m10

# A proof that ends in anything but PASS fails the target
m10:
	rm -rf $(WORK)/m10
	python3 prepare.py M10 $(WORK)/m10
	cd $(WORK)/m10 && sby -f m10.sby > sby.log 2>&1; status=$$?; tail -3 sby.log; \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' sby.log; then echo "PASS: M10 equivalent to the design"; \
	  else echo "FAIL: M10 proof did not pass"; exit 1; fi
