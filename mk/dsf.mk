# Downstream framer: builder and PHY stage testbenches

DSF_BUILD := $(BUILD)/dsf
DSF_TB := $(CW_ROOT)/dv/dsf

UNIT_TESTS += test-dsf
LINT_TOPS += cw_dsf_build:rtl/dsf/dsf.f
LINT_TOPS += cw_dsf_build:rtl/dsf/dsf.f:ONU_COUNT=16,ALLOC_COUNT=128
LINT_TOPS += cw_dsf_build:rtl/dsf/dsf.f:ONU_COUNT=256,ALLOC_COUNT=2048
LINT_TOPS += cw_dsf_pack:rtl/dsf/dsf.f
LINT_TOPS += cw_dsf_phy:rtl/dsf/dsf.f
LINT_TOPS += cw_dsf_regs:rtl/dsf/dsf.f

# Testbench code is not held to the RTL lint rules (make lint covers the RTL),
# so Verilator's warnings on it are reported but do not stop the build.
DSF_VERILATOR_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style

# one simulator run: name, top, seed, extra arguments
# A run passes only if it exits 0 and prints its "N passed, 0 failed" line.
define dsf_sim
	@cd $(DSF_BUILD) && $(SIM) $(SIM_FLAGS) -F $(DSF_TB)/$(2).f --top $(2) --seed $(3) $(4) > $(1).log 2>&1; \
	status=$$?; printf '%-22s %s\n' $(1) "$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1).log | tail -n 1)"; \
	if [ $$status -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$$' $(1).log; then \
	  echo "FAIL $(1): see $(DSF_BUILD)/$(1).log"; exit 1; fi
endef

# one Verilator build and run: top, arguments
define dsf_verilate
	@cd $(DSF_BUILD) && verilator $(DSF_VERILATOR_FLAGS) --Mdir obj_$(1) -F $(DSF_TB)/$(1).f \
	  --top-module $(1) > $(1)_verilate.log 2>&1 || { echo "FAIL Verilator build of $(1)"; exit 1; }
	@cd $(DSF_BUILD) && obj_$(1)/V$(1) $(2) > $(1)_verilator.log 2>&1; status=$$?; \
	printf '%-22s %s\n' "$(1) (Verilator)" "$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1)_verilator.log | tail -n 1)"; \
	if [ $$status -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$$' $(1)_verilator.log; then \
	  echo "FAIL $(1) under Verilator"; exit 1; fi
endef

.PHONY: test-dsf target-dsf dsf-verilator

test-dsf:
	@mkdir -p $(DSF_BUILD)
	$(call dsf_sim,build_crypt,tb_dsf_build,1,+frames=3 +crypt=1)
	$(call dsf_sim,build_clear,tb_dsf_build,2,+frames=3 +crypt=0)
	$(call dsf_sim,build_small,tb_dsf_build,3,+frames=2 -GONU_COUNT=16 -GALLOC_COUNT=128)
	$(call dsf_sim,build_end_fill,tb_dsf_build,8,+frames=3 +end_fill)
	$(call dsf_sim,build_reset,tb_dsf_build,4,+frames=2 +reset_at=15000)
	$(call dsf_sim,build_end_cut1,tb_dsf_build,14,+frames=3 +end_fill +end_lanes=2)
	$(call dsf_sim,build_end_cut2,tb_dsf_build,15,+frames=3 +end_fill +end_lanes=3)
	$(call dsf_sim,build_full_maps,tb_dsf_build,16,+frames=3 +full_maps)
	$(call dsf_sim,build_full_maps_small,tb_dsf_build,17,+frames=3 +full_maps -GONU_COUNT=16 -GALLOC_COUNT=128)
	$(call dsf_sim,phy_regular,tb_dsf_phy,1,+frames=2 +ready=0 +source=0)
	$(call dsf_sim,phy_bursty,tb_dsf_phy,2,+frames=2 +ready=1 +source=0)
	$(call dsf_sim,phy_regular_paced,tb_dsf_phy,3,+frames=2 +ready=0 +source=1)
	$(call dsf_sim,phy_bursty_paced,tb_dsf_phy,4,+frames=2 +ready=1 +source=1)
	$(call dsf_sim,build_random_start,tb_dsf_build,7,+frames=1 $(call SIM_RANDOM_INIT,7,cw_dsf_build))
	$(call dsf_sim,phy_random_start,tb_dsf_phy,7,+frames=1 +ready=1 +source=1 $(call SIM_RANDOM_INIT,7,cw_dsf_phy))
	$(call dsf_sim,phy_reset,tb_dsf_phy,5,+frames=2 +ready=1 +source=1 +reset_at=20000)
	$(call dsf_sim,phy_short_frames,tb_dsf_phy,9,+frames=300 +ready=2 +source=0 +short_frames)

# both testbenches under Verilator, outside make test because make coverage
# builds and runs them
dsf-verilator:
	@mkdir -p $(DSF_BUILD)
	$(call dsf_verilate,tb_dsf_build,+frames=1)
	$(call dsf_verilate,tb_dsf_phy,+frames=1 +ready=1 +source=1 +reset_at=5000)

# longer runs, outside CI
target-dsf:
	@mkdir -p $(DSF_BUILD)
	$(call dsf_sim,build_long1,tb_dsf_build,11,+frames=12 +crypt=1)
	$(call dsf_sim,build_long2,tb_dsf_build,12,+frames=12 +crypt=0)
	$(call dsf_sim,build_long_large,tb_dsf_build,13,+frames=8 -GONU_COUNT=256 -GALLOC_COUNT=2048)
	$(call dsf_sim,phy_long_bursty,tb_dsf_phy,11,+frames=8 +ready=1 +source=1)
	$(call dsf_sim,phy_long_regular,tb_dsf_phy,12,+frames=8 +ready=0 +source=1)
	$(call dsf_sim,phy_long_short_frames,tb_dsf_phy,13,+frames=3000 +ready=2 +source=0 +short_frames)
