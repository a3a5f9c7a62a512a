# lip_ct formal proof and its reachability covers, outside make test
.PHONY: formal-ct
formal-ct:
	mkdir -p $(BUILD_DIR)/formal-ct
	cd dv/formal/ct && sby -f -d $(BUILD_DIR)/formal-ct/bmc ct.sby bmc
	cd dv/formal/ct && sby -f -d $(BUILD_DIR)/formal-ct/cover ct.sby cover

# The same for S1 and S2 of the CS build
.PHONY: formal-ct-cs
formal-ct-cs:
	mkdir -p $(BUILD_DIR)/formal-ct-cs
	cd dv/formal/ct && sby -f -d $(BUILD_DIR)/formal-ct-cs/bmc ct_cs.sby bmc
	cd dv/formal/ct && sby -f -d $(BUILD_DIR)/formal-ct-cs/cover ct_cs.sby cover
