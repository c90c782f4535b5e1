# gate-level simulation of the synthesized netlist, a release check outside CI
# (netlist from SEY_GLS_NETLIST, or from the make synth folder SEY_SYNTH_DIR)

.PHONY: gls gls_reset gls_smoke

gls gls_reset gls_smoke: GLS_STEP = $(or $(patsubst gls_%,%,$(filter gls_%,$@)),all)

gls gls_reset gls_smoke:
	@SEY_GLS_DIR='$(BUILD)/gls' GLS_TB='$(TOP_TB)' GLS_CSOURCES='$(TOP_CSOURCES)' \
	  bash syn/gls.sh $(GLS_STEP)
