// top unit bound checkers
