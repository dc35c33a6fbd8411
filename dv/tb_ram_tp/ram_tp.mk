# Two-port RAM wrapper runs: the synthesis view with the macro models, and the
# behavioural view, each against the testbench's reference array

RAM_TP_SEED ?= 1

# Shapes as DEPTHxWIDTH: the stage's memories at full and layout size, then
# shapes that pick each macro kind, a partly used last row, an address
# narrower than the macro's, and the largest array that stays in flops
RAM_TP_SHAPES := 32768x128 32768x127 1024x128 200x46 32x200 48x100 16x300 64x64
RAM_TP_VIEWS := macro model

ram_tp_view = $(word 1,$(subst -, ,$(1)))
ram_tp_shape = $(subst x, ,$(word 2,$(subst -, ,$(1))))
ram_tp_params = -GDEPTH=$(word 1,$(call ram_tp_shape,$(1))) -GWIDTH=$(word 2,$(call ram_tp_shape,$(1)))

RAM_TP_TARGETS := $(foreach view,$(RAM_TP_VIEWS),$(addprefix ram-tp-$(view)-,$(RAM_TP_SHAPES)))

.PHONY: ram-tp $(RAM_TP_TARGETS)

ram-tp: $(RAM_TP_TARGETS)

$(RAM_TP_TARGETS): ram-tp-%:
	@$(call sim_run,ram_tp_$*,dv/tb_ram_tp/tb_ram_tp_$(call ram_tp_view,$*).f,tb_ram_tp,$(RAM_TP_SEED),+SEED=$(RAM_TP_SEED),$(call ram_tp_params,$*))
	@grep -q '^TEST ram_tp PASSED$$' $(BUILD)/sim/ram_tp_$*/run.log || { \
	  echo "FAIL ram_tp_$*: no pass line, log in $(BUILD)/sim/ram_tp_$*/run.log"; exit 1; }

TEST_TARGETS += $(RAM_TP_TARGETS)
