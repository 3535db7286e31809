// Snoops on every state and their races
