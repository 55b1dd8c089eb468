DMA_BUILD := $(BUILD)/dma
DMA_SRCS  := rtl/mar_pkg.sv rtl/mar_fifo.sv rtl/mar_ram_1r1w.sv \
             rtl/mar_dma_rd.sv rtl/mar_dma_wr.sv rtl/mar_dma.sv \
             dv/dma/tb_mar_dma_pkg.sv dv/dma/tb_mar_dma_axi.sv dv/dma/tb_mar_dma_spad.sv \
             dv/dma/tb_mar_dma.sv
DMA_SEEDS := 1 2
# seeds that fail on a listed known issue print XFAIL and do not fail the target
DMA_XFAIL_SEEDS :=

.PHONY: test-dma
test-dma:
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR_SIM) --timescale 1ns/1ps --top-module tb_mar_dma -Mdir $(DMA_BUILD)/obj -o tb_mar_dma $(DMA_SRCS)
	@for seed in $(DMA_SEEDS); do \
	  log=$(DMA_BUILD)/seed$$seed.log; \
	  $(DMA_BUILD)/obj/tb_mar_dma +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    > $$log 2>&1; rc=$$?; cat $$log; \
	  passed=1; if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log; then passed=0; fi; \
	  case " $(DMA_XFAIL_SEEDS) " in \
	    *" $$seed "*) if [ $$passed -eq 1 ]; then echo "XPASS test-dma seed $$seed (listed as a known issue)"; \
	                  else echo "XFAIL test-dma seed $$seed (listed as a known issue)"; fi ;; \
	    *) if [ $$passed -eq 0 ]; then echo "FAIL test-dma seed $$seed"; exit 1; fi ;; \
	  esac; \
	done

UNIT_TESTS += test-dma
