UNIT_TESTS += test-tile

TILE_DIR := $(BUILD)/tile
TILE_RTL := $(wildcard rtl/common/*.v rtl/tile/*.v rtl/ggu/*.v)

.PHONY: test-tile

$(TILE_DIR)/tb: $(TILE_RTL) dv/unit/tile/tb_tile.sv dv/sva/bw_tile_chk.sv
	mkdir -p $(TILE_DIR)
	verilator $(VL_FLAGS) -Mdir $(TILE_DIR)/obj -f rtl/common/common.f -f rtl/tile/tile.f \
	  dv/unit/tile/tb_tile.sv dv/sva/bw_tile_chk.sv --top-module tb_tile -o ../tb > $(TILE_DIR)/build.log 2>&1

$(TILE_DIR)/minimal: $(TILE_RTL) dv/unit/tile/tb_tile.sv dv/sva/bw_tile_chk.sv
	mkdir -p $(TILE_DIR)
	verilator $(VL_FLAGS) -DBW_NO_SAES -Mdir $(TILE_DIR)/obj_minimal -f rtl/common/common.f -f rtl/tile/tile.f \
	  dv/unit/tile/tb_tile.sv dv/sva/bw_tile_chk.sv --top-module tb_tile -o ../minimal > $(TILE_DIR)/minimal.log 2>&1

$(TILE_DIR)/dist: $(TILE_RTL) dv/unit/tile/tb_tile_dist.sv
	mkdir -p $(TILE_DIR)
	verilator $(VL_FLAGS) -Mdir $(TILE_DIR)/obj_dist -f rtl/common/common.f rtl/tile/bw_tile_dist.v \
	  dv/unit/tile/tb_tile_dist.sv --top-module tb_tile_dist -o ../dist > $(TILE_DIR)/dist.log 2>&1

$(TILE_DIR)/dist.txt: dv/unit/tile/gen_dist_vectors.py dv/model/bwmodel/fp.py dv/model/bwmodel/sparse.py | venv
	mkdir -p $(TILE_DIR)
	$(PY) dv/unit/tile/gen_dist_vectors.py --seed 3 --out $@

$(TILE_DIR)/vectors.txt: dv/unit/tile/tile_ref.py dv/unit/tile/gen_tile_vectors.py dv/model/bwmodel/fp.py dv/model/bwmodel/gaussian.py \
  dv/model/bwmodel/vec.py | venv
	mkdir -p $(TILE_DIR)
	$(PY) dv/unit/tile/gen_tile_vectors.py --seed 1 --out $@

$(TILE_DIR)/minimal.txt: dv/unit/tile/tile_ref.py dv/unit/tile/gen_tile_vectors.py | venv
	mkdir -p $(TILE_DIR)
	$(PY) dv/unit/tile/gen_tile_vectors.py --seed 2 --no-saes --out $@

test-tile: $(TILE_DIR)/tb $(TILE_DIR)/minimal $(TILE_DIR)/dist $(TILE_DIR)/vectors.txt $(TILE_DIR)/minimal.txt \
  $(TILE_DIR)/dist.txt
	@set -o pipefail; status=0; rm -f $(TILE_DIR)/results.txt; \
	for run in "tb +vectors=$(TILE_DIR)/vectors.txt +seed=1 +ready=100" \
	           "tb +vectors=$(TILE_DIR)/vectors.txt +seed=2 +ready=50" \
	           "tb +vectors=$(TILE_DIR)/vectors.txt +seed=3 +ready=15" \
	           "minimal +vectors=$(TILE_DIR)/minimal.txt +seed=4 +ready=60" \
	           "dist +vectors=$(TILE_DIR)/dist.txt +seed=5"; do \
	  $(TILE_DIR)/$$run $(VL_RUN_FLAGS) | tee -a $(TILE_DIR)/results.txt | grep -E "FAIL|passed|Assert|rror" || status=1; \
	done; \
	$(call sim_run,-Irtl/include -f rtl/common/common.f -f rtl/tile/tile.f dv/unit/tile/tb_tile.sv \
	  dv/sva/bw_tile_chk.sv +vectors=$(TILE_DIR)/vectors.txt +ready=40,tb_tile,5) 2>&1 \
	  | tee -a $(TILE_DIR)/results.txt | grep -E "FAIL|passed|rror" || status=1; \
	awk -v status=$$status '/: [0-9]+ passed, [0-9]+ failed/ {p += $$(NF-3); f += $$(NF-1); n++} \
	  /Assertion failed|%Error/ {f++} \
	  END {if (n != 6) f++; printf "test-tile: %d passed, %d failed\n", p, f; exit (f > 0 || status != 0)}' \
	  $(TILE_DIR)/results.txt

# The simulator runs of test-tile alone, with no Verilator build, as a short test for the tile mutants.
.PHONY: test-tile-quick
test-tile-quick: $(TILE_DIR)/vectors.txt
	@set -o pipefail; status=0; rm -f $(TILE_DIR)/quick.txt; \
	for ready in 100 40; do \
	  $(call sim_run,-Irtl/include -f rtl/common/common.f -f rtl/tile/tile.f dv/unit/tile/tb_tile.sv \
	    dv/sva/bw_tile_chk.sv +vectors=$(TILE_DIR)/vectors.txt +ready=$$ready,tb_tile,5) 2>&1 \
	    | tee -a $(TILE_DIR)/quick.txt | grep -E "FAIL|passed|rror" || status=1; \
	done; \
	awk -v status=$$status '/: [0-9]+ passed, [0-9]+ failed/ {p += $$(NF-3); f += $$(NF-1); n++} \
	  /Assertion failed|%Error/ {f++} \
	  END {if (n != 2) f++; printf "test-tile-quick: %d passed, %d failed\n", p, f; exit (f > 0 || status != 0)}' \
	  $(TILE_DIR)/quick.txt

# EMIT cycles per pixel over the whole batches of 64 pixels, by path and channel count, with no backpressure
.PHONY: perf-tile
perf-tile: $(TILE_DIR)/tb $(TILE_DIR)/vectors.txt
	@set -o pipefail; $(TILE_DIR)/tb +vectors=$(TILE_DIR)/vectors.txt +seed=1 +ready=100 +cycles $(VL_RUN_FLAGS) \
	  | tee $(TILE_DIR)/perf.txt | grep -E "passed"
	@awk '/^emit .*writer items/ {gsub(",", ""); path = $$4; cycles = $$5; items = $$7; key = path " " $$10; \
	  if (items == 65) {c[key] += cycles; n[key] += 64; b[key]++; seen[path] = 1}} \
	  END {name[0] = "L0"; name[1] = "L1"; name[2] = "Full"; \
	  for (k in b) {split(k, f, " "); printf "perf-tile: %s at %d channels, %d batches of 64, %.1f cycles per pixel\n", \
	  name[f[1]], f[2], b[k], c[k] / n[k]}; \
	  if (!seen[0] || !seen[1] || !seen[2]) {print "perf-tile: a path has no whole batch"; exit 1}}' $(TILE_DIR)/perf.txt
