# Sweep, swap, commit and error tests: name and fixed seed
