# The model class is defined for the simulation main alone, so that the runtime files of
# Verilator compile alike in every bench and the compiler cache serves them once.
stg_main.o: CPPFLAGS += -DSTG_TOP=$(VM_PREFIX)
