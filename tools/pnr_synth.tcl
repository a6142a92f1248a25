# Keep every register in its own polarity so the equivalence checker can pair them
set_design_rules -same_polarity
