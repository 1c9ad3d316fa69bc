# Synthesis and slow-corner timing at 384 MHz on ASAP7, outside CI
SYNTH_DIR := $(BUILD)/synth
SYNTH_UNITS ?=

.PHONY: synth synth-report

# With SYNTH_UNITS only those units are synthesized and reported, without the
# whole design
synth:
	mkdir -p $(SYNTH_DIR)
	SYN_BUILD=$(SYNTH_DIR) SYN_UNITS="$(SYNTH_UNITS)" syn/synth.sh
	$(MAKE) synth-report

synth-report:
	python3 syn/synth_report.py --units syn/units.txt --build $(SYNTH_DIR) \
	  --lib-dir $(FLOW_HOME)/platforms/asap7/lib/NLDM --out $(SYNTH_DIR)/report.txt $(SYNTH_UNITS)
