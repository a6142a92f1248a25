# Keep every register in its own polarity so the equivalence checker can pair them
set_design_rules -same_polarity
# Aim synthesis at 90% of the period. The last 10% stays out of area recovery,
# so routing keeps that margin; the clock in the constraints is unchanged.
set_layout_estimate -figures {aim 0.9}
