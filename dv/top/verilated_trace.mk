# Read by the make of the top-level simulator after its generated makefile. The value-change
# code of the trace runs only while a case dumps, so it is compiled like the run-once code,
# with its flags and precompiled header.
TRACE_OBJS := $(foreach name,$(VM_SUPPORT_FAST),$(if $(findstring __Trace__,$(name)),$(name).o))

$(TRACE_OBJS): $(VK_PCH_H).slow.gch
$(TRACE_OBJS): override OPT_FAST = $(OPT_SLOW)
$(TRACE_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
