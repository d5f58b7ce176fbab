# Data pins only

# Leave recovery and removal checks out of this step. The reset nets have no buffers until
# repair at placement, so their checks would only drive repair on nets that are rebuilt later.
set ::sta_recovery_removal_checks_enabled 0
puts "zt: recovery and removal checks off for this step"
