DMA_OUT := $(BUILD)/dma
DMA_SRC := rtl/ej_ram_1r1w.v rtl/ej_dma.v rtl/ej_res.v dv/vip/ej_axi_mem.sv dv/dma/ej_dma_chk.sv dv/dma/ej_res_chk.sv \
  dv/dma/ej_dma_tb.sv
DMA_SEEDS ?= 1 2 3 4 5

TESTS += test-dma

.PHONY: build-dma test-dma

build-dma: $(DMA_OUT)/Vej_dma_tb

$(DMA_OUT)/Vej_dma_tb: $(DMA_SRC) $(wildcard $(RTL_INC)/*.vh)
	@mkdir -p $(DMA_OUT)
	$(VERILATOR) $(VFLAGS) --top-module ej_dma_tb -Mdir $(DMA_OUT) -o Vej_dma_tb $(DMA_SRC)

test-dma: $(DMA_OUT)/Vej_dma_tb
	@for seed in $(DMA_SEEDS); do \
	  $(DMA_OUT)/Vej_dma_tb $(VRUN) +verilator+seed+$$seed +seed=$$seed > $(DMA_OUT)/seed$$seed.log 2>&1; \
	  grep -q "^PASS ej_dma_tb" $(DMA_OUT)/seed$$seed.log || { tail -n 20 $(DMA_OUT)/seed$$seed.log; exit 1; }; \
	  grep "^PASS ej_dma_tb" $(DMA_OUT)/seed$$seed.log; \
	done

# the chain checker against a behavioral chain, clean and with each fault it must catch
CHAIN_CHK_OUT := $(BUILD)/dma/chain
CHAIN_CHK_SRC := dv/chain/ej_chain_chk.sv dv/chain/ej_chain_chk_tb.sv
CHAIN_CHK_FAULTS := 1 2 3 4 5 6 7 8 9 10 11 12 13

TESTS += test-chain-chk

.PHONY: test-chain-chk

$(CHAIN_CHK_OUT)/Vej_chain_chk_tb: $(CHAIN_CHK_SRC)
	@mkdir -p $(CHAIN_CHK_OUT)
	$(VERILATOR) $(VFLAGS) --top-module ej_chain_chk_tb -Mdir $(CHAIN_CHK_OUT) -o Vej_chain_chk_tb $(CHAIN_CHK_SRC)

test-chain-chk: $(CHAIN_CHK_OUT)/Vej_chain_chk_tb
	$(CHAIN_CHK_OUT)/Vej_chain_chk_tb $(VRUN) +chain_drained > $(CHAIN_CHK_OUT)/clean.log 2>&1; \
	  grep -q "^PASS ej_chain_chk_tb" $(CHAIN_CHK_OUT)/clean.log || { cat $(CHAIN_CHK_OUT)/clean.log; exit 1; }
	@for fault in $(CHAIN_CHK_FAULTS); do \
	  $(CHAIN_CHK_OUT)/Vej_chain_chk_tb $(VRUN) +fault=$$fault > $(CHAIN_CHK_OUT)/fault$$fault.log 2>&1; \
	  if grep -q "Assertion failed.*ej_chain_chk" $(CHAIN_CHK_OUT)/fault$$fault.log; then \
	    echo "fault $$fault caught"; \
	  else \
	    echo "fault $$fault missed"; exit 1; \
	  fi; \
	done
