// arrays unit bound checkers
