# Synthesis and slow-corner timing at 384 MHz on ASAP7, outside CI
SYNTH_DIR := $(BUILD)/synth
SYNTH_UNITS ?=

.PHONY: synth synth-report

synth:
	mkdir -p $(SYNTH_DIR)
	SYN_BUILD=$(SYNTH_DIR) SYN_UNITS="$(SYNTH_UNITS)" syn/synth.sh
	$(MAKE) synth-report

# Memory sizes and tilings come from the elaborated design
synth-report:
	slang --quiet -DSYNTHESIS -DCL_ASAP7_MACROS --ignore-unknown-modules \
	  -f $(RTL_F) --top cl_top --ast-json $(SYNTH_DIR)/design.json
	python3 syn/synth_report.py --units syn/units.txt --build $(SYNTH_DIR) \
	  --ast $(SYNTH_DIR)/design.json --lib-dir $(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  --out $(SYNTH_DIR)/report.txt
