# lip_ct formal proof and its reachability covers, outside make test
.PHONY: formal-ct
formal-ct:
	mkdir -p $(BUILD_DIR)/formal-ct
	cd dv/formal/ct && sby -f -d $(BUILD_DIR)/formal-ct/bmc ct.sby bmc
	cd dv/formal/ct && sby -f -d $(BUILD_DIR)/formal-ct/cover ct.sby cover
