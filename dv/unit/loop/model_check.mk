# Loop processor against the reference model: make -f model_check.mk model_check model_check_small model_check_full

include Makefile

CHECK_SEEDS ?= 1 2 3
CHECK_SRC := -f rtl/sim_macros.f $(RTL) $(UNIT_LIB) -f dv/model/model.f $(HERE)/tb_loop_model.sv

.PHONY: model_check model_check_small model_check_full model_check_blank model_check_blank_small \
  model_check_reset_one model_check_reset_one_small

model_check:
	cd $(ROOT) && for seed in $(CHECK_SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(CHECK_SRC),tb_loop_model,$$seed) || exit 1; \
	done

model_check_small:
	cd $(ROOT) && for seed in $(CHECK_SEEDS); do \
	  echo "seed $$seed small build"; \
	  $(call sim_run,-DJSH_SMALL $(CHECK_SRC),tb_loop_model,$$seed) || exit 1; \
	done

model_check_full:
	cd $(ROOT) && for seed in $(CHECK_SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(CHECK_SRC),tb_loop_model,$$seed) || exit 1; \
	done

# Dumps with blank counts: none, partly, half, over half, whole halves and whole epochs
model_check_blank:
	cd $(ROOT) && for seed in $(CHECK_SEEDS); do \
	  echo "seed $$seed with blank counts"; \
	  $(call sim_run,$(CHECK_SRC) +BLANK,tb_loop_model,$$seed) || exit 1; \
	done

model_check_blank_small:
	cd $(ROOT) && for seed in $(CHECK_SEEDS); do \
	  echo "seed $$seed small build with blank counts"; \
	  $(call sim_run,-DJSH_SMALL $(CHECK_SRC) +BLANK,tb_loop_model,$$seed) || exit 1; \
	done

# Core resets of one edge in traffic, each followed by a start and a register read in the first cycle
model_check_reset_one:
	cd $(ROOT) && for seed in $(CHECK_SEEDS); do \
	  echo "seed $$seed with resets of one edge"; \
	  $(call sim_run,$(CHECK_SRC) +RESET_ONE,tb_loop_model,$$seed) || exit 1; \
	done

model_check_reset_one_small:
	cd $(ROOT) && for seed in $(CHECK_SEEDS); do \
	  echo "seed $$seed small build with resets of one edge"; \
	  $(call sim_run,-DJSH_SMALL $(CHECK_SRC) +RESET_ONE,tb_loop_model,$$seed) || exit 1; \
	done
