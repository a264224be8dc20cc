// Lint waivers for slang
