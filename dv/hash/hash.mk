# Hash generator: generated test inputs and the unit testbench

HASH_BUILDS := flow host
HASH_SEED ?= 1
HASH_CASES := $(foreach build,$(HASH_BUILDS),hash_vectors_$(build).txt false_digest_$(build).txt \
  zlib_keys_$(build).txt)

HASH_SIM_TARGETS := $(addprefix hash-sim-,$(HASH_BUILDS))
HASH_VLT_TARGETS := $(addprefix hash-vlt-,$(HASH_BUILDS))

.PHONY: hash-cases hash-cases-check $(HASH_SIM_TARGETS) $(HASH_VLT_TARGETS)

# Rewrite the committed inputs from their generators
hash-cases:
	python3 dv/hash/gen_hash_vectors.py --outdir dv/tests/cases
	python3 dv/tests/gen_crafted_keys.py --outdir dv/tests/cases
	python3 dv/tests/gen_zlib_keys.py --outdir dv/tests/cases

# Regenerate into the build folder and compare with the committed inputs
hash-cases-check:
	@mkdir -p $(BUILD)/hash/cases
	@echo "regenerate hash vectors, crafted keys and zlib keys"
	@python3 dv/hash/gen_hash_vectors.py --outdir $(BUILD)/hash/cases > $(BUILD)/hash/cases/gen.log
	@python3 dv/tests/gen_crafted_keys.py --outdir $(BUILD)/hash/cases >> $(BUILD)/hash/cases/gen.log
	@python3 dv/tests/gen_zlib_keys.py --outdir $(BUILD)/hash/cases >> $(BUILD)/hash/cases/gen.log
	@for file in $(HASH_CASES); do \
	  diff -q dv/tests/cases/$$file $(BUILD)/hash/cases/$$file > /dev/null || { \
	    echo "FAIL dv/tests/cases/$$file differs from its generator's output"; exit 1; }; \
	done

# A run passes only if its summary line shows checks and no error
hash_passed = grep -Eq '^tb_hash: [1-9][0-9]* checks, 0 errors$$' $(1) || { \
  echo "FAIL hash testbench: no passing summary in $(1)"; exit 1; }

$(HASH_SIM_TARGETS): hash-sim-%:
	@$(call sim_run,tb_hash_$*,dv/hash/tb_hash_$*.f,tb_hash,$(HASH_SEED),+vectors=dv/tests/cases/hash_vectors_$*.txt)
	@$(call hash_passed,$(BUILD)/sim/tb_hash_$*/run.log)

$(HASH_VLT_TARGETS): hash-vlt-%:
	@$(call vlt_run,tb_hash_$*,dv/hash/tb_hash_$*.f,tb_hash,$(HASH_SEED),+vectors=dv/tests/cases/hash_vectors_$*.txt)
	@$(call hash_passed,$(BUILD)/vlt/tb_hash_$*/run.log)

TEST_TARGETS += hash-cases-check $(HASH_SIM_TARGETS) $(HASH_VLT_TARGETS)
