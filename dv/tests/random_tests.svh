// Random traffic against the reference model
