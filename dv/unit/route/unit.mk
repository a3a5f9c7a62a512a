# lip_route unit test, RD and CS builds
ROUTE_BUILD := $(BUILD_DIR)/unit-route
ROUTE_SOURCES := rtl/lip_pkg.sv rtl/if/lip_stream_if.sv rtl/if/lip_pass_if.sv \
	$(shell cat rtl/route/files.f) dv/unit/route/tb_route.sv

.PHONY: test-route test-route-rd test-route-cs
test-route: test-route-rd test-route-cs

test-route-rd:
	mkdir -p $(ROUTE_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 --top-module tb_route -GBUILD=0 -Mdir $(ROUTE_BUILD) -o tb_route \
		$(ROUTE_SOURCES) >$(ROUTE_BUILD)/build.log 2>&1 || { tail -40 $(ROUTE_BUILD)/build.log; exit 1; }
	$(ROUTE_BUILD)/tb_route $(SIM_ARGS)

test-route-cs:
	mkdir -p $(ROUTE_BUILD)-cs
	$(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 --top-module tb_route -GBUILD=1 -Mdir $(ROUTE_BUILD)-cs -o tb_route \
		$(ROUTE_SOURCES) >$(ROUTE_BUILD)-cs/build.log 2>&1 || { tail -40 $(ROUTE_BUILD)-cs/build.log; exit 1; }
	$(ROUTE_BUILD)-cs/tb_route $(SIM_ARGS)

UNIT_TESTS += test-route
