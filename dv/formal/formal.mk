# Formal proofs

FORMAL_OUT := $(BUILD)/formal
FORMAL_ONLY ?=

.PHONY: formal

# Run every proof job and mutant equivalence proof: make formal, or
# make formal FORMAL_ONLY="job job.task"
formal: | $(LOGS)
	python3 dv/formal/run_formal.py --jobs $(JOBS) --out $(FORMAL_OUT) \
	  $(if $(strip $(FORMAL_ONLY)),--only "$(FORMAL_ONLY)") 2>&1 | tee $(LOGS)/formal.log

# Top-level tests that exercise the concurrent versions of the proved
# properties in the simulator, in the ground and flight builds
TOP_TESTS_SIM += scan_config_r5:1:0 scan_config_r5:1:8 pkt_crc_fail:1:0 pkt_crc_fail:1:8

# Compressed hosts of both builds, for the decompressor steps in dv/tb/bind/compress_props.sv
TOP_TESTS_SIM += compress_care_bits:1:0 compress_flight_stream:1:8

# Core wrappers: the voted WIR under upsets and the wrapper serial port of the hosts,
# for dv/tb/bind/wrapper_props.sv and the WSP rules of dv/tb/bind/scan_host_props.sv
TOP_TESTS_SIM += wrap_w5_reset_upset:1:0 wrap_w2_intest:1:8
