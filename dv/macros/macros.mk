# simulation models of the ASAP7 memory macros and of the hold buffer cell at their pins, for the
# builds that define CRB_ASAP7_MACROS as synthesis does; a unit build adds RAM_VFLAGS to its Verilator line
MACRO_MODELS := $(wildcard dv/macros/*.sv)
MACRO_VFLAGS := +define+CRB_ASAP7_MACROS $(MACRO_MODELS)
RAM_VFLAGS ?=
RAM_DEPS = $(if $(RAM_VFLAGS),$(MACRO_MODELS))
