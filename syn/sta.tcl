# Slow-corner timing of a synthesized netlist

source [file join [file dirname [info script]] report.tcl]

# Load the netlist and constraints
suppress_msg 1212
define_corners WC
foreach lib $env(QPH_LIBS) {
  read_liberty -corner WC $lib
}
read_verilog $env(QPH_NETLIST)
link_design $env(QPH_TOP)
read_sdc $env(QPH_SDC)

# Time data pins only. Resets stay unbuffered until placement, so their
# recovery and removal checks are left to the layout.
set sta_recovery_removal_checks_enabled 0

check_setup -verbose

# Write the summary
set paths [qph_read_paths $env(QPH_PATHS) $env(QPH_TOP)]
qph_report $env(QPH_OUT)/summary.txt $env(QPH_OUT)/timing.rpt {WC} $paths
