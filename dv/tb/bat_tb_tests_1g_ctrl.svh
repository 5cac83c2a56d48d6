// Control-plane tests of the 1.25 Gb/s upstream path at the top level
