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
	ct_pass_s1:ct:ct:pass_s1 \
	ct_pass_s1_wide:ct:ct:pass_s1_wide \
	ct_pass_s2:ct:ct:pass_s2 \
	ct_pass_s3:ct:ct:pass_s3 \
	ct_idle_rd:ct:ct:idle_rd \
	ct_idle_cs:ct:ct:idle_cs \
	seq_queue:seq:seq:queue \
	seq_records:seq:seq:records \
	seq_interlock:seq:seq:interlock \
	axi_route:axi:axi:route \
	axi_order:axi:axi:order \
	out_power:out:power:prove

formal_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(FORMAL_PROOFS))))
FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(p))))
FORMAL_SOURCES := $(wildcard dv/formal/*/*.sv dv/formal/*/*.sby rtl/*.sv rtl/*/*.sv)

# A proof that fails, stays undecided or runs out of time writes its status
# and still succeeds as a make step, so every proof gets its line. The
# summary then fails the target and removes that result, so the proof runs
# again next time. Yosys once died with a segmentation fault while building
# a model that it built cleanly on every other run, so a proof whose tool
# crashed is run once more, and its line says so. A second crash is an ERROR.
$(FORMAL_DIR)/%.result: $(FORMAL_SOURCES)
	@mkdir -p $(FORMAL_DIR)
	@cd dv/formal/$(call formal_field,$*,2) && \
	for attempt in 1 2; do \
	  rm -rf $(abspath $(FORMAL_DIR))/$*; \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_DIR))/$* \
		$(call formal_field,$*,3).sby $(call formal_field,$*,4) \
		> $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	  rc=$$?; \
	  grep -q 'finished (returncode=-11)' $(abspath $(FORMAL_DIR))/$*.log || break; \
	  cp $(abspath $(FORMAL_DIR))/$*.log $(abspath $(FORMAL_DIR))/$*.crash.log; \
	done; \
	note=; [ $$attempt -eq 2 ] && note=", rerun after a tool crash"; \
	times > $(abspath $(FORMAL_DIR))/$*.times; \
	seconds=$$(tail -1 $(abspath $(FORMAL_DIR))/$*.times | awk '{ for (i = 1; i <= 2; i++) { split($$i, t, /[ms]/); s += 60 * t[1] + t[2] } } END { printf "%d", s + 0.5 }'); \
	status=$$(cut -d' ' -f1 $(abspath $(FORMAL_DIR))/$*/status 2>/dev/null); \
	if [ $$rc -eq 124 ]; then status=TIMEOUT; fi; \
	if [ -z "$$status" ]; then status=ERROR; fi; \
	config=$(abspath $(FORMAL_DIR))/$*/config.sby; \
	if grep -q '^mode prove' $$config 2>/dev/null; then kind=unbounded; \
	else kind="bounded, depth $$(awk '$$1 == "depth" { print $$2 }' $$config 2>/dev/null)"; fi; \
	printf '%-8s %-12s %-20s %5d s CPU%s\n' "$$status" "$*" "$$kind" $$seconds "$$note" > $@

.PHONY: formal formal-ct formal-ct-cs formal-faults
formal: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_NAMES)))
	@cat $^
	@passed=$$(grep -c '^PASS ' $^ /dev/null | awk -F: '{s += $$NF} END {print s}'); \
	total=$(words $^); \
	echo "$$passed passed, $$(( total - passed )) failed"; \
	grep -L '^PASS ' $^ | xargs -r rm -f; \
	[ $$passed -eq $$total ]

formal-ct: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,ct_pass_a ct_pass_b ct_pass_c ct_pass_d ct_idle_rd))
	@cat $^
	@failed=$$(grep -L '^PASS ' $^); rm -f $$failed; [ -z "$$failed" ]

formal-ct-cs: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,ct_pass_s1 ct_pass_s1_wide ct_pass_s2 ct_pass_s3 ct_idle_cs))
	@cat $^
	@failed=$$(grep -L '^PASS ' $^); rm -f $$failed; [ -z "$$failed" ]

# Deliberate test bugs: each row of faults.tsv is applied to its own copy of
# rtl/ and must make its proof fail
FORMAL_FAULTS := dv/formal/faults.tsv

formal-faults: $(FORMAL_FAULTS) $(FORMAL_SOURCES)
	@status=0; \
	while IFS=$$'\t' read -r id proof file line old new; do \
	  [ "$$id" = id ] && continue; \
	  copy=$(abspath $(FORMAL_DIR))/faults/$$id; \
	  rm -rf $$copy; mkdir -p $$copy/dv; \
	  cp -r rtl $$copy/; cp -r dv/formal $$copy/dv/; \
	  if ! awk -v n="$$line" -v old="$$old" -v new="$$new" \
	      'NR == n { i = index($$0, old); if (i == 0) bad = 1; else $$0 = substr($$0, 1, i - 1) new substr($$0, i + length(old)) } \
	       { print } END { exit bad }' $$file > $$copy/$$file; then \
	    printf '%-8s %-4s %-12s %s:%s\n' ERROR $$id $$proof $$file $$line; status=1; continue; \
	  fi; \
	  spec=$$(echo '$(FORMAL_PROOFS)' | tr ' ' '\n' | grep "^$$proof:"); \
	  sby_file=$$(echo $$spec | cut -d: -f3); task=$$(echo $$spec | cut -d: -f4); folder=$$(echo $$spec | cut -d: -f2); \
	  ( cd $$copy/dv/formal/$$folder && timeout $(FORMAL_TIMEOUT) sby -f -d $$copy/run $$sby_file.sby $$task < /dev/null ) \
	    > $$copy/sby.log 2>&1; \
	  result=$$(cut -d' ' -f1 $$copy/run/status 2>/dev/null); \
	  if [ "$$result" = FAIL ]; then verdict=CAUGHT; else verdict=MISSED; status=1; fi; \
	  printf '%-8s %-4s %-12s %s:%s\n' $$verdict $$id $$proof $$file $$line; \
	done < $(FORMAL_FAULTS); \
	exit $$status
