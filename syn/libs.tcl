# -----------------------------------------------------------------------------
# libs.tcl : slow-corner cell and macro libraries
# -----------------------------------------------------------------------------

set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Output-pin timing groups in the ASAP7 SIMPLE library are harmless
suppress_msg 1212

# Cell libraries first, so their ps unit applies to the constraints
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $libdir/asap7sc7p5t_$group
}
foreach lib [glob $libdir/fakeram*.lib $libdir/fakeregfile*.lib] {
  read_liberty $lib
}
