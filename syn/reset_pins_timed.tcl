set ::sta_recovery_removal_checks_enabled 1
