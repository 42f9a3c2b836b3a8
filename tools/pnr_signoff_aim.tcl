# Steps, repairs and reports after synthesis time the design as sign-off reads it
set_signoff_aim
