# Reset driver linked to the testbench model

VPATH += $(GATE_SOURCE)

gate_reset: gate_reset.o $(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a $(VM_HIER_LIBS)
	$(LINK) $(LDFLAGS) $^ $(LOADLIBES) $(LDLIBS) $(LIBS) -o $@
