# Hide the port aliases of flattened instances, keep registers and unit outputs
rename -hide w:u_* t:$*dff* %x:+[Q] t:hem_* %co1 %u %d

# Hide an inner name where the net also has an outer one
rename -hide w:* w:u_* %d w:$* %d %a w:u_* %i
