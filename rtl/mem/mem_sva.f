// mem unit bound checkers
