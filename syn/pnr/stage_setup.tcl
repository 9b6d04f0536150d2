# Timer settings of every layout stage

source $::env(PLATFORM_SETUP_TCL)

# Check recovery and removal at asynchronous set and reset pins
set sta_recovery_removal_checks_enabled 1
