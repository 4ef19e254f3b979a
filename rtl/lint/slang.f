// Lint waivers, each with its reason
