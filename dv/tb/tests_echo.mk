# Echo processing and gate tests: name and fixed seed
