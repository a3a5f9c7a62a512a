# Synthesis and timing entry points
-include $(sort $(wildcard syn/*/synth.mk))
-include dv/formal/formal.mk
-include dv/mutants/eqy/eqy.mk
