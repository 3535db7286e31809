// slang waivers, one a line with its reason
