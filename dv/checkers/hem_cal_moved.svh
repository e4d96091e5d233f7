// Calibration correction after a move

// Clamp the target to LIMIT and cut the change towards it at STEP
function automatic logic [15:0] moved(logic [15:0] old_angle, logic [15:0] target, logic move,
                                      logic [15:0] step, logic [14:0] limit);
  logic signed [17:0] bound;
  logic signed [17:0] cut;
  logic signed [17:0] goal;
  logic signed [17:0] change;
  bound = 18'(limit);
  cut   = 18'(step);
  goal  = 18'($signed(target));
  if (goal > bound) goal = bound;
  if (goal < -bound) goal = -bound;
  change = goal - 18'($signed(old_angle));
  if (change > cut) change = cut;
  if (change < -cut) change = -cut;
  return move ? old_angle + change[15:0] : old_angle;
endfunction
