# lip_route unit test, RD and CS builds
ROUTE_BUILD := $(BUILD_DIR)/unit-route
ROUTE_SOURCES := rtl/lip_pkg.sv rtl/if/lip_stream_if.sv rtl/if/lip_pass_if.sv \
	$(shell cat rtl/route/files.f) dv/unit/route/tb_route.sv
ROUTE_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/route/*)

.PHONY: build-route test-route build-route-rd build-route-cs test-route-rd test-route-cs
UNIT_TESTS += test-route
ROUTE_BINS := $(ROUTE_BUILD)/tb_route $(ROUTE_BUILD)-cs/tb_route
UNIT_BINS += $(ROUTE_BINS)
build-route: $(ROUTE_BINS)
build-route-rd: $(ROUTE_BUILD)/tb_route
build-route-cs: $(ROUTE_BUILD)-cs/tb_route
test-route: test-route-rd test-route-cs

$(ROUTE_BUILD)/tb_route: $(ROUTE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_route -GBUILD=0 -Mdir $(@D) -o tb_route \
		$(ROUTE_SOURCES) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(ROUTE_BUILD)-cs/tb_route: $(ROUTE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_route -GBUILD=1 -Mdir $(@D) -o tb_route \
		$(ROUTE_SOURCES) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-route-rd: $(ROUTE_BUILD)/tb_route
	$< $(SIM_ARGS)

test-route-cs: $(ROUTE_BUILD)-cs/tb_route
	$< $(SIM_ARGS)
