# The unit tests step the reference model in every cycle, so its objects are built with
# optimization while the generated C++ of the design stays at the level run_unit.sh sets.
cdc.o cdg.o common.o cpr.o ctl.o ctl_unit.o dmap.o eq.o eqa.o fe.o foe.o fs.o receiver.o tr.o: override OPT_FAST = -O2
