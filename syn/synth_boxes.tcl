# Glue build black boxes

# Empty every instance of each unit
# slang names each instance of a module below the top module$path, so the pattern covers all of
# them. The hierarchy pass then drops the sub-modules that only the emptied units used, and keeps
# the cell library.
foreach unit $::env(CG_BOXES) {
  log "synth_boxes: emptying $unit"
  blackbox "${unit}\$*"
}
hierarchy -top $::env(DESIGN_NAME)
