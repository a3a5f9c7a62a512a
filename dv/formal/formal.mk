# SymbiYosys proofs, one line of result each
FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 900
CI_TARGETS += formal

# name, folder, sby file, task
FORMAL_PROOFS := \
	fifo_flops:queue:queue:fifo_flops \
	fifo_ram:queue:queue:fifo_ram \
	skid:queue:queue:skid \
	ct_pass_a:ct:ct:pass_a \
	ct_pass_b:ct:ct:pass_b \
	ct_pass_c:ct:ct:pass_c \
	ct_pass_d:ct:ct:pass_d \
	ct_pass_s1:ct:ct_cs:pass_s1 \
	ct_pass_s2:ct:ct_cs:pass_s2 \
	ct_pass_s3:ct:ct_cs:pass_s3 \
	out_power:out:power:prove

formal_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(FORMAL_PROOFS))))
FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(p))))
FORMAL_SOURCES := $(wildcard dv/formal/*/*.sv dv/formal/*/*.sby rtl/*.sv rtl/*/*.sv)

# A proof that fails, stays undecided or runs out of time writes its status
# and still succeeds as a make step, so every proof gets its line. The
# summary then fails the target and removes that result, so the proof runs
# again next time.
$(FORMAL_DIR)/%.result: $(FORMAL_SOURCES)
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	@cd dv/formal/$(call formal_field,$*,2) && \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_DIR))/$* \
		$(call formal_field,$*,3).sby $(call formal_field,$*,4) \
		> $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	rc=$$?; \
	times > $(abspath $(FORMAL_DIR))/$*.times; \
	seconds=$$(tail -1 $(abspath $(FORMAL_DIR))/$*.times | awk '{ for (i = 1; i <= 2; i++) { split($$i, t, /[ms]/); s += 60 * t[1] + t[2] } } END { printf "%d", s + 0.5 }'); \
	status=$$(cut -d' ' -f1 $(abspath $(FORMAL_DIR))/$*/status 2>/dev/null); \
	if [ $$rc -eq 124 ]; then status=TIMEOUT; fi; \
	if [ -z "$$status" ]; then status=ERROR; fi; \
	config=$(abspath $(FORMAL_DIR))/$*/config.sby; \
	if grep -q '^mode prove' $$config 2>/dev/null; then kind=unbounded; \
	else kind="bounded, depth $$(awk '$$1 == "depth" { print $$2 }' $$config 2>/dev/null)"; fi; \
	printf '%-8s %-12s %-20s %5d s CPU\n' "$$status" "$*" "$$kind" $$seconds > $@

.PHONY: formal formal-ct formal-ct-cs
formal: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_NAMES)))
	@cat $^
	@passed=$$(grep -c '^PASS ' $^ /dev/null | awk -F: '{s += $$NF} END {print s}'); \
	total=$(words $^); \
	echo "$$passed passed, $$(( total - passed )) failed"; \
	grep -L '^PASS ' $^ | xargs -r rm -f; \
	[ $$passed -eq $$total ]

formal-ct: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,ct_pass_a ct_pass_b ct_pass_c ct_pass_d))
	@cat $^
	@failed=$$(grep -L '^PASS ' $^); rm -f $$failed; [ -z "$$failed" ]

formal-ct-cs: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,ct_pass_s1 ct_pass_s2 ct_pass_s3))
	@cat $^
	@failed=$$(grep -L '^PASS ' $^); rm -f $$failed; [ -z "$$failed" ]
