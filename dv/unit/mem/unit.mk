# ============================================================================
# unit.mk : memory library, weight FIFO and banked buffer tests
# ============================================================================

VERILATOR ?= verilator

MEM_BUILD    := $(BUILD_DIR)/mem
MEM_DV       := dv/unit/mem
MEM_VFLAGS   := --cc --exe --build --assert --x-assign unique --x-initial unique \
                -CFLAGS -O1 -CFLAGS -std=c++17 -CFLAGS -I$(CURDIR)/$(MEM_DV)
MEM_LIST     := $(shell cat $(RTL_DIR)/gn_pkg.f) $(shell grep -v '^-f' $(RTL_DIR)/gn_mem.f)
MEM_SOURCES  := $(patsubst rtl/%,$(RTL_DIR)/%,$(MEM_LIST))
MEM_BINARIES := secded/Vgn_mem_secded_tb fifo/Vgn_mem_fifo_tb wfifo/Vgn_wfifo abuf/Vgn_abuf \
                accbuf/Vgn_accbuf
MEM_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7
MEM_LOGS     ?= $(MEM_BUILD)

.PHONY: test-mem

$(MEM_BUILD)/secded/Vgn_mem_secded_tb: $(MEM_SOURCES) $(MEM_DV)/gn_mem_secded_tb.sv \
    $(MEM_DV)/test_secded.cpp $(MEM_DV)/tb_common.h
	@mkdir -p $(@D)
	$(VERILATOR) $(MEM_VFLAGS) --Mdir $(MEM_BUILD)/secded --top-module gn_mem_secded_tb \
	    $(MEM_SOURCES) $(MEM_DV)/gn_mem_secded_tb.sv $(MEM_DV)/test_secded.cpp

$(MEM_BUILD)/fifo/Vgn_mem_fifo_tb: $(MEM_SOURCES) $(MEM_DV)/gn_mem_fifo_tb.sv \
    $(MEM_DV)/test_fifo.cpp $(MEM_DV)/tb_common.h
	@mkdir -p $(@D)
	$(VERILATOR) $(MEM_VFLAGS) --Mdir $(MEM_BUILD)/fifo --top-module gn_mem_fifo_tb \
	    $(MEM_SOURCES) $(MEM_DV)/gn_mem_fifo_tb.sv $(MEM_DV)/test_fifo.cpp

$(MEM_BUILD)/wfifo/Vgn_wfifo: $(MEM_SOURCES) $(MEM_DV)/mem_public.vlt $(MEM_DV)/test_wfifo.cpp \
    $(MEM_DV)/tb_common.h $(MEM_DV)/tb_flip.h
	@mkdir -p $(@D)
	$(VERILATOR) $(MEM_VFLAGS) --vpi --Mdir $(MEM_BUILD)/wfifo --top-module gn_wfifo -GEccBits=6 \
	    $(MEM_DV)/mem_public.vlt $(MEM_SOURCES) $(MEM_DV)/test_wfifo.cpp

MEM_BANKBUF_DEPS := $(MEM_SOURCES) $(MEM_DV)/mem_public.vlt $(MEM_DV)/test_bankbuf.cpp \
    $(MEM_DV)/tb_common.h $(MEM_DV)/tb_flip.h $(MEM_DV)/tb_fields.h

$(MEM_BUILD)/abuf/Vgn_abuf: $(MEM_BANKBUF_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(MEM_VFLAGS) --vpi --Mdir $(MEM_BUILD)/abuf --top-module gn_abuf -GNumPorts=3 -GEccBits=6 \
	    -CFLAGS -DNUM_PORTS=3 $(MEM_DV)/mem_public.vlt $(MEM_SOURCES) $(MEM_DV)/test_bankbuf.cpp

$(MEM_BUILD)/accbuf/Vgn_accbuf: $(MEM_BANKBUF_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(MEM_VFLAGS) --vpi --Mdir $(MEM_BUILD)/accbuf --top-module gn_accbuf -GNumPorts=13 -GEccBits=6 \
	    -CFLAGS -DNUM_PORTS=13 -CFLAGS -DPRIORITY_PORTS=8 -CFLAGS -DBANKBUF_ACC $(MEM_DV)/mem_public.vlt $(MEM_SOURCES) \
	    $(MEM_DV)/test_bankbuf.cpp

test-mem: $(addprefix $(MEM_BUILD)/,$(MEM_BINARIES))
	@status=0; \
	for binary in $(MEM_BINARIES); do \
	  echo "== mem $${binary%%/*}"; \
	  $(MEM_BUILD)/$$binary $(MEM_RUN_ARGS) || status=1; \
	done; \
	echo "== mem badsize"; \
	VERILATOR=$(VERILATOR) $(MEM_DV)/check_badsize.sh $(MEM_LOGS)/badsize || status=1; \
	exit $$status

UNIT_TESTS += test-mem
