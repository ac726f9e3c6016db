# Before the clock tree: the reset net was buffered during placement, so its recovery and removal are timed
# from here on. The flow clears SDC_FILE at this step, so the file is found from this script.
set ::sch_reset_tree 1
read_sdc [file join [file dirname [file normalize [info script]]] .. sch_top.sdc]
