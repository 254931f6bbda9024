// mshr unit bound checkers
